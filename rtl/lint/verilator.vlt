`verilator_config

// The assertion macros disable on !rst_ni, which Verilator counts as a
// synchronous use of the reset that the flops take asynchronously. The
// synchronizer flops drive every rst_ni below the top.
lint_off -rule SYNCASYNCNET -file "*rtl/*.sv" -match "*: '*rst_ni'"
lint_off -rule SYNCASYNCNET -file "*rtl/sgi_rst_sync.sv" -match "*: '*u_rst_sync.sync_q'"

// The channel takes whole set-up and status structs, and each unit inside
// it reads only its own fields. The scheduler reads the channel's timing,
// priority, weight and verify lead, and the fail-log writer its LOG_CAP.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgi_chan.sv" -match "*'cfg_i'*"

// Of the global set-up the channel reads the handshake timeout. The
// scheduler, the fail-log writer and the fetch path read the rest.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgi_chan.sv" -match "*'glob_cfg_i'*"

// Of the fetch status the register file reads ecc_corrected, and only the
// fetch path's testbench reads discard_busy.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgi_chan.sv" -match "*'fetch_status_i'*"

// Of the fail-log status the register file reads the drop flag and the
// overflow count.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgi_chan.sv" -match "*'log_status_i'*"

// The fail-log writer takes the whole global set-up and reads only its log
// fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgi_faillog.sv" -match "*'glob_cfg_i'*"

// The check-bit RAM is a 32-bit macro, of which each line uses 16 bits; the
// upper half is written zero and never read back.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgi_prefetch_bank.sv" -match "*'ram_check'*"
