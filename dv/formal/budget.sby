# Admitted weight within the budget, small build, unbounded

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS -DSGI_SMALL -I. sgi_pkg.sv sgi_sched_time.sv sgi_sched.sv sgi_regs_chan.sv sgi_regs.sv budget_harness.sv --top budget_harness
prep -top budget_harness
async2sync
chformal -assume -early

[files]
# Paths from the repository root, where make formal runs
rtl/sgi_pkg.sv
rtl/sgi_assert.svh
rtl/sgi_sched_time.sv
rtl/sgi_sched.sv
rtl/sgi_regs_chan.sv
rtl/sgi_regs.sv
dv/formal/budget_harness.sv
