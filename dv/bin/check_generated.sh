#!/usr/bin/env bash
# Regenerate the committed constant tables and compare them with the committed copies
set -u
cd "$(dirname "$0")/../.."
tmp=$(mktemp -d)
status=0

echo "check_generated: LDPC code table"
python3 dv/scripts/ldpc_code.py --package "$tmp/crz_ldpc_code_pkg.sv" --header "$tmp/crz_ldpc_code.h" > /dev/null || status=1
cmp -s "$tmp/crz_ldpc_code_pkg.sv" rtl/ldpc/crz_ldpc_code_pkg.sv || { echo "stale: rtl/ldpc/crz_ldpc_code_pkg.sv"; status=1; }
cmp -s "$tmp/crz_ldpc_code.h" dv/model/crz_ldpc_code.h || { echo "stale: dv/model/crz_ldpc_code.h"; status=1; }

echo "check_generated: modulation count table"
cp rtl/modcode/crz_mod_count_pkg.sv "$tmp/committed.sv"
python3 dv/scripts/mod_count_table.py > /dev/null || status=1
if ! cmp -s "$tmp/committed.sv" rtl/modcode/crz_mod_count_pkg.sv; then
  echo "stale: rtl/modcode/crz_mod_count_pkg.sv"
  cp "$tmp/committed.sv" rtl/modcode/crz_mod_count_pkg.sv
  status=1
fi

echo "check_generated: acquisition fit tables"
cp rtl/loops/crz_loop_fit_pkg.sv "$tmp/committed_fit.sv"
python3 dv/scripts/loop_fit_table.py > /dev/null || status=1
if ! cmp -s "$tmp/committed_fit.sv" rtl/loops/crz_loop_fit_pkg.sv; then
  echo "stale: rtl/loops/crz_loop_fit_pkg.sv"
  cp "$tmp/committed_fit.sv" rtl/loops/crz_loop_fit_pkg.sv
  status=1
fi

echo "check_generated: register header"
python3 sw/gen_regs.py --check > /dev/null || { echo "stale: register files"; status=1; }

rm -rf "$tmp"
exit $status
