#!/usr/bin/env bash
# Regenerate the committed constant tables and compare them with the committed copies
set -u
cd "$(dirname "$0")/../.."
tmp=$(mktemp -d)
status=0

# Run a generator that rewrites its table in place, and put the committed copy back if it differs
check_in_place() {
  local table=$1 generator=$2
  cp "$table" "$tmp/committed"
  python3 "$generator" > /dev/null || status=1
  if ! cmp -s "$tmp/committed" "$table"; then
    echo "stale: $table"
    cp "$tmp/committed" "$table"
    status=1
  fi
}

echo "check_generated: LDPC code table"
python3 dv/scripts/ldpc_code.py --package "$tmp/crz_ldpc_code_pkg.sv" --header "$tmp/crz_ldpc_code.h" > /dev/null || status=1
cmp -s "$tmp/crz_ldpc_code_pkg.sv" rtl/ldpc/crz_ldpc_code_pkg.sv || { echo "stale: rtl/ldpc/crz_ldpc_code_pkg.sv"; status=1; }
cmp -s "$tmp/crz_ldpc_code.h" dv/model/crz_ldpc_code.h || { echo "stale: dv/model/crz_ldpc_code.h"; status=1; }

echo "check_generated: modulation count table"
check_in_place rtl/modcode/crz_mod_count_pkg.sv dv/scripts/mod_count_table.py

echo "check_generated: acquisition fit tables"
check_in_place rtl/loops/crz_loop_fit_pkg.sv dv/scripts/loop_fit_table.py

echo "check_generated: register header"
python3 sw/gen_regs.py --check > /dev/null || { echo "stale: register files"; status=1; }

rm -rf "$tmp"
exit $status
