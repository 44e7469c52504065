# Run the vote and decision tasks on Bitwuzla, which solves them in a third to a tenth of the CPU
# time of Yices. The other tasks take about as long or longer on Bitwuzla.
[tasks]
thresholds planes
planes0 planes
planes1 planes
planes2 planes
planes3 planes
vote bitwuzla
pipeline
decision_reset decision
decision_a decision bitwuzla
decision_b decision bitwuzla
decision_c decision bitwuzla
decision_d decision bitwuzla
cover

[options]
planes: mode bmc
planes: depth 3
vote: mode prove
vote: depth 1
pipeline: mode bmc
pipeline: depth 12
decision: mode bmc
decision: depth 6
decision_a: skip 5
decision_b: skip 5
decision_c: skip 5
decision_d: skip 5
cover: mode cover
cover: depth 8

[engines]
bitwuzla: smtbmc bitwuzla
~bitwuzla: smtbmc yices

[script]
thresholds: read_slang -G CHECK=0 --top crz_fdts_planes_formal crz_pkg.sv crz_fdts_const.sv crz_fdts_planes.sv crz_fdts_planes_formal.sv
planes0: read_slang -G CHECK=1 -G HISTORY=0 --top crz_fdts_planes_formal crz_pkg.sv crz_fdts_const.sv crz_fdts_planes.sv crz_fdts_planes_formal.sv
planes1: read_slang -G CHECK=1 -G HISTORY=1 --top crz_fdts_planes_formal crz_pkg.sv crz_fdts_const.sv crz_fdts_planes.sv crz_fdts_planes_formal.sv
planes2: read_slang -G CHECK=1 -G HISTORY=2 --top crz_fdts_planes_formal crz_pkg.sv crz_fdts_const.sv crz_fdts_planes.sv crz_fdts_planes_formal.sv
planes3: read_slang -G CHECK=1 -G HISTORY=3 --top crz_fdts_planes_formal crz_pkg.sv crz_fdts_const.sv crz_fdts_planes.sv crz_fdts_planes_formal.sv
planes: prep -top crz_fdts_planes_formal
vote: read_slang --top crz_fdts_vote_formal crz_fdts_vote.sv crz_fdts_vote_formal.sv
vote: prep -top crz_fdts_vote_formal
pipeline: read_slang --top crz_fdts_formal crz_pkg.sv crz_sample_if.sv crz_decision_if.sv crz_cfg_if.sv crz_fdts_const.sv crz_fdts_planes.sv crz_fdts_vote.sv crz_fdts_level.sv crz_fdts_lane.sv crz_fdts.sv crz_fdts_checker.sv crz_fdts_formal.sv
pipeline: prep -top crz_fdts_formal
decision_reset: read_slang -G FROM_RESET=1 --top crz_fdts_decision_formal crz_pkg.sv crz_sample_if.sv crz_decision_if.sv crz_cfg_if.sv crz_fdts_const.sv crz_fdts_planes.sv crz_fdts_vote.sv crz_fdts_level.sv crz_fdts_lane.sv crz_fdts.sv crz_fdts_checker.sv crz_fdts_decision_formal.sv
decision_a: read_slang -G SAMPLE_W=3 -G FROM_RESET=0 -G FIX_TARGET=1 -G TARGET=12'hD03 --top crz_fdts_decision_formal crz_pkg.sv crz_sample_if.sv crz_decision_if.sv crz_cfg_if.sv crz_fdts_const.sv crz_fdts_planes.sv crz_fdts_vote.sv crz_fdts_level.sv crz_fdts_lane.sv crz_fdts.sv crz_fdts_checker.sv crz_fdts_decision_formal.sv
decision_b: read_slang -G SAMPLE_W=3 -G FROM_RESET=0 -G FIX_TARGET=1 -G TARGET=12'hD12 --top crz_fdts_decision_formal crz_pkg.sv crz_sample_if.sv crz_decision_if.sv crz_cfg_if.sv crz_fdts_const.sv crz_fdts_planes.sv crz_fdts_vote.sv crz_fdts_level.sv crz_fdts_lane.sv crz_fdts.sv crz_fdts_checker.sv crz_fdts_decision_formal.sv
decision_c: read_slang -G SAMPLE_W=3 -G SAMPLE_SHIFT=4 -G FROM_RESET=0 -G FIX_TARGET=1 -G TARGET=12'hD03 --top crz_fdts_decision_formal crz_pkg.sv crz_sample_if.sv crz_decision_if.sv crz_cfg_if.sv crz_fdts_const.sv crz_fdts_planes.sv crz_fdts_vote.sv crz_fdts_level.sv crz_fdts_lane.sv crz_fdts.sv crz_fdts_checker.sv crz_fdts_decision_formal.sv
decision_d: read_slang -G SAMPLE_W=3 -G SAMPLE_SHIFT=4 -G FROM_RESET=0 -G FIX_TARGET=1 -G TARGET=12'hD12 --top crz_fdts_decision_formal crz_pkg.sv crz_sample_if.sv crz_decision_if.sv crz_cfg_if.sv crz_fdts_const.sv crz_fdts_planes.sv crz_fdts_vote.sv crz_fdts_level.sv crz_fdts_lane.sv crz_fdts.sv crz_fdts_checker.sv crz_fdts_decision_formal.sv
decision: prep -top crz_fdts_decision_formal
decision: flatten
decision: opt -full
decision: wreduce
decision: opt -full
decision: wreduce
decision: opt_clean
cover: read_slang --top crz_fdts_formal crz_pkg.sv crz_sample_if.sv crz_decision_if.sv crz_cfg_if.sv crz_fdts_const.sv crz_fdts_planes.sv crz_fdts_vote.sv crz_fdts_level.sv crz_fdts_lane.sv crz_fdts.sv crz_fdts_checker.sv crz_fdts_formal.sv
cover: prep -top crz_fdts_formal

[files]
../../../rtl/pkg/crz_pkg.sv
../../../rtl/if/crz_sample_if.sv
../../../rtl/if/crz_decision_if.sv
../../../rtl/if/crz_cfg_if.sv
../../../rtl/fdts/crz_fdts_const.sv
../../../rtl/fdts/crz_fdts_planes.sv
../../../rtl/fdts/crz_fdts_vote.sv
../../../rtl/fdts/crz_fdts_level.sv
../../../rtl/fdts/crz_fdts_lane.sv
../../../rtl/fdts/crz_fdts.sv
../../../rtl/fdts/crz_fdts_checker.sv
crz_fdts_formal.sv
crz_fdts_decision_formal.sv
crz_fdts_planes_formal.sv
crz_fdts_vote_formal.sv
