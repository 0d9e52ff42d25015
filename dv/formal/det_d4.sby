# D4 decision of tdr_det_d4 against brute force at reduced width

# The nearest-point search costs the solver far more than the other checks,
# so it runs at the smallest widths.
[tasks]
rule_w6_t7 rule w6_t7
rule_w6_t4 rule w6_t4
nearest_w3 nearest w3
minimum_w4 minimum w4
cover_w6_t4 cover w6_t4

# The pipeline has no feedback and every register is loaded from the inputs
# within two clocks, so depth 3 (steps 0 to 2) covers every reachable state.
[options]
~cover: mode bmc
cover: mode cover
depth 3

[engines]
smtbmc yices

[script]
w3: read_slang -I . -G WIDTH=3 -G THRESHOLD=2 -G AMPLITUDE=2 tdr_pkg.sv tdr_det_d4.sv tdr_det_d4_check.sv fv_det_d4.sv --top fv_det_d4
w4: read_slang -I . -G WIDTH=4 -G THRESHOLD=5 -G AMPLITUDE=4 tdr_pkg.sv tdr_det_d4.sv tdr_det_d4_check.sv fv_det_d4.sv --top fv_det_d4
w6_t7: read_slang -I . -G WIDTH=6 -G THRESHOLD=7 -G AMPLITUDE=8 tdr_pkg.sv tdr_det_d4.sv tdr_det_d4_check.sv fv_det_d4.sv --top fv_det_d4
w6_t4: read_slang -I . -G WIDTH=6 -G THRESHOLD=4 -G AMPLITUDE=4 tdr_pkg.sv tdr_det_d4.sv tdr_det_d4_check.sv fv_det_d4.sv --top fv_det_d4
prep -top fv_det_d4
# A property that the reader drops would pass unseen, so count them first
select -assert-count 10 fv_det_d4/t:$check
rule: chformal -remove fv_det_d4/a_nearest fv_det_d4/a_minimum
nearest: chformal -remove fv_det_d4/a_minimum
minimum: chformal -remove fv_det_d4/t:$check fv_det_d4/a_minimum %d
~cover: chformal -remove -cover

[files]
../../rtl/tdr_pkg.sv
../../rtl/tdr_assert.svh
../../rtl/tdr_det_d4.sv
tdr_det_d4_check.sv
fv_det_d4.sv
