# Stimulus held over its whole shift period, small build, unbounded

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DORDER_TIMING -DFORMAL -DSYNTHESIS -DSGI_SMALL -I. sgi_pkg.sv sgi_prpg.sv sgi_wport_poll.sv sgi_wport_intake.sv sgi_wport_seq.sv sgi_wport.sv order_harness.sv --top order_harness
prep -top order_harness
async2sync
chformal -assume -early

[files]
# Paths from the repository root, where make formal runs
rtl/sgi_pkg.sv
rtl/sgi_assert.svh
rtl/sgi_prpg.sv
rtl/sgi_wport_poll.sv
rtl/sgi_wport_intake.sv
rtl/sgi_wport_seq.sv
rtl/sgi_wport.sv
dv/unit/prpg/prpg_lanes.svh
dv/formal/order_harness.sv
