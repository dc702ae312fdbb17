+incdir+.
sgi_pkg.sv

// Common pieces
sgi_fifo.sv
sgi_rr_arb.sv
sgi_rst_sync.sv
sgi_ram_1rw.sv
sgi_ecc_enc.sv
sgi_ecc_dec.sv

// Host target and scheduler
sgi_regs_chan.sv
sgi_regs.sv
sgi_sched_time.sv
sgi_sched.sv

// Fetch path
sgi_axi_rd.sv
sgi_prefetch_bank.sv
sgi_prefetch_chan.sv
sgi_prefetch.sv
sgi_fetch.sv

// Channel
sgi_crc.sv
sgi_interp_extract.sv
sgi_interp_out.sv
sgi_lbist.sv
sgi_interp_intake.sv
sgi_interp_lead.sv
sgi_interp_issue.sv
sgi_interp.sv
sgi_prpg.sv
sgi_wport_poll.sv
sgi_wport_intake.sv
sgi_wport_seq.sv
sgi_wport.sv
sgi_capseq.sv
sgi_misr.sv
sgi_cmp.sv
sgi_iso.sv
sgi_chan.sv

// Fail log and top
sgi_faillog.sv
sgi_top.sv
