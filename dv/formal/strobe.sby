# Strobes and decompressor control only after isolation is acknowledged,
# decompressor control low in wrapper reset, small build, unbounded

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS -DSGI_SMALL -I. sgi_pkg.sv sgi_iso.sv sgi_prpg.sv sgi_wport_poll.sv sgi_wport_intake.sv sgi_wport_seq.sv sgi_wport.sv sgi_capseq.sv strobe_harness.sv --top strobe_harness
prep -top strobe_harness
async2sync
chformal -assume -early

[files]
# Paths from the repository root, where make formal runs
rtl/sgi_pkg.sv
rtl/sgi_assert.svh
rtl/sgi_iso.sv
rtl/sgi_prpg.sv
rtl/sgi_wport_poll.sv
rtl/sgi_wport_intake.sv
rtl/sgi_wport_seq.sv
rtl/sgi_wport.sv
rtl/sgi_capseq.sv
dv/formal/strobe_harness.sv
