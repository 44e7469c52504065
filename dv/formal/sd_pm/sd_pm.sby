# Reduced widths: 6-bit path metrics and step metrics of 0 to 10 (branch metrics of at most 5
# per bit), so the spread limit is 20 and a candidate is at most 30 above the best state,
# below half of the modulo range as at the full widths.
# Each task proves one lemma by 1-induction and assumes every lemma one clock back.
[tasks]
state0
state1
state2
state3
state4
state5
state6
state7
state8
state9
state10
state11
state12
state13
state14
state15
group0
group1
group2
group3
spread

[options]
mode prove
depth 1
timeout 600

[engines]
~spread: smtbmc yices
spread: smtbmc bitwuzla

[script]
state0: read_slang -G METRIC_W=6 -G BRANCH_W=4 -G STEP_MAX=10 -G CHECK=0 --top crz_sd_pm_formal crz_pkg.sv crz_sd_pkg.sv crz_sd_acs.sv crz_sd_pm_formal.sv
state1: read_slang -G METRIC_W=6 -G BRANCH_W=4 -G STEP_MAX=10 -G CHECK=1 --top crz_sd_pm_formal crz_pkg.sv crz_sd_pkg.sv crz_sd_acs.sv crz_sd_pm_formal.sv
state2: read_slang -G METRIC_W=6 -G BRANCH_W=4 -G STEP_MAX=10 -G CHECK=2 --top crz_sd_pm_formal crz_pkg.sv crz_sd_pkg.sv crz_sd_acs.sv crz_sd_pm_formal.sv
state3: read_slang -G METRIC_W=6 -G BRANCH_W=4 -G STEP_MAX=10 -G CHECK=3 --top crz_sd_pm_formal crz_pkg.sv crz_sd_pkg.sv crz_sd_acs.sv crz_sd_pm_formal.sv
state4: read_slang -G METRIC_W=6 -G BRANCH_W=4 -G STEP_MAX=10 -G CHECK=4 --top crz_sd_pm_formal crz_pkg.sv crz_sd_pkg.sv crz_sd_acs.sv crz_sd_pm_formal.sv
state5: read_slang -G METRIC_W=6 -G BRANCH_W=4 -G STEP_MAX=10 -G CHECK=5 --top crz_sd_pm_formal crz_pkg.sv crz_sd_pkg.sv crz_sd_acs.sv crz_sd_pm_formal.sv
state6: read_slang -G METRIC_W=6 -G BRANCH_W=4 -G STEP_MAX=10 -G CHECK=6 --top crz_sd_pm_formal crz_pkg.sv crz_sd_pkg.sv crz_sd_acs.sv crz_sd_pm_formal.sv
state7: read_slang -G METRIC_W=6 -G BRANCH_W=4 -G STEP_MAX=10 -G CHECK=7 --top crz_sd_pm_formal crz_pkg.sv crz_sd_pkg.sv crz_sd_acs.sv crz_sd_pm_formal.sv
state8: read_slang -G METRIC_W=6 -G BRANCH_W=4 -G STEP_MAX=10 -G CHECK=8 --top crz_sd_pm_formal crz_pkg.sv crz_sd_pkg.sv crz_sd_acs.sv crz_sd_pm_formal.sv
state9: read_slang -G METRIC_W=6 -G BRANCH_W=4 -G STEP_MAX=10 -G CHECK=9 --top crz_sd_pm_formal crz_pkg.sv crz_sd_pkg.sv crz_sd_acs.sv crz_sd_pm_formal.sv
state10: read_slang -G METRIC_W=6 -G BRANCH_W=4 -G STEP_MAX=10 -G CHECK=10 --top crz_sd_pm_formal crz_pkg.sv crz_sd_pkg.sv crz_sd_acs.sv crz_sd_pm_formal.sv
state11: read_slang -G METRIC_W=6 -G BRANCH_W=4 -G STEP_MAX=10 -G CHECK=11 --top crz_sd_pm_formal crz_pkg.sv crz_sd_pkg.sv crz_sd_acs.sv crz_sd_pm_formal.sv
state12: read_slang -G METRIC_W=6 -G BRANCH_W=4 -G STEP_MAX=10 -G CHECK=12 --top crz_sd_pm_formal crz_pkg.sv crz_sd_pkg.sv crz_sd_acs.sv crz_sd_pm_formal.sv
state13: read_slang -G METRIC_W=6 -G BRANCH_W=4 -G STEP_MAX=10 -G CHECK=13 --top crz_sd_pm_formal crz_pkg.sv crz_sd_pkg.sv crz_sd_acs.sv crz_sd_pm_formal.sv
state14: read_slang -G METRIC_W=6 -G BRANCH_W=4 -G STEP_MAX=10 -G CHECK=14 --top crz_sd_pm_formal crz_pkg.sv crz_sd_pkg.sv crz_sd_acs.sv crz_sd_pm_formal.sv
state15: read_slang -G METRIC_W=6 -G BRANCH_W=4 -G STEP_MAX=10 -G CHECK=15 --top crz_sd_pm_formal crz_pkg.sv crz_sd_pkg.sv crz_sd_acs.sv crz_sd_pm_formal.sv
group0: read_slang -G METRIC_W=6 -G BRANCH_W=4 -G STEP_MAX=10 -G CHECK=16 --top crz_sd_pm_formal crz_pkg.sv crz_sd_pkg.sv crz_sd_acs.sv crz_sd_pm_formal.sv
group1: read_slang -G METRIC_W=6 -G BRANCH_W=4 -G STEP_MAX=10 -G CHECK=17 --top crz_sd_pm_formal crz_pkg.sv crz_sd_pkg.sv crz_sd_acs.sv crz_sd_pm_formal.sv
group2: read_slang -G METRIC_W=6 -G BRANCH_W=4 -G STEP_MAX=10 -G CHECK=18 --top crz_sd_pm_formal crz_pkg.sv crz_sd_pkg.sv crz_sd_acs.sv crz_sd_pm_formal.sv
group3: read_slang -G METRIC_W=6 -G BRANCH_W=4 -G STEP_MAX=10 -G CHECK=19 --top crz_sd_pm_formal crz_pkg.sv crz_sd_pkg.sv crz_sd_acs.sv crz_sd_pm_formal.sv
spread: read_slang -G METRIC_W=6 -G BRANCH_W=4 -G STEP_MAX=10 -G CHECK=20 --top crz_sd_pm_formal crz_pkg.sv crz_sd_pkg.sv crz_sd_acs.sv crz_sd_pm_formal.sv
prep -top crz_sd_pm_formal

[files]
../../../rtl/pkg/crz_pkg.sv
../../../rtl/soft/crz_sd_pkg.sv
../../../rtl/soft/crz_sd_acs.sv
crz_sd_pm_formal.sv
