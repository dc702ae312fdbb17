[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -DSGI_SMALL -I. sgi_pkg.sv sgi_sched_time.sv sgi_sched.sv sgi_regs_chan.sv sgi_regs.sv sched_budget_harness.sv --top sched_budget_harness
prep -top sched_budget_harness
async2sync
chformal -assume -early

[files]
../../../../rtl/sgi_pkg.sv
../../../../rtl/sgi_assert.svh
../../../../rtl/sgi_sched_time.sv
../../../../rtl/sgi_sched.sv
../../../../rtl/sgi_regs_chan.sv
../../../../rtl/sgi_regs.sv
sched_budget_harness.sv
