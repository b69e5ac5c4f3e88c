`verilator_config
// Waivers for the bound checkers, read by make lint after the RTL's own waivers. Each
// rule names its file and the signal or module it is for.

// Reset gate outputs left open. These checkers gate their assertions on check_n alone
// and never read the reset_seen flag of kap_reset_seen.
lint_off -rule PINCONNECTEMPTY -file "*dv/checkers/kap_fifo_chk.sv" -match "*'reset_seen'"
lint_off -rule PINCONNECTEMPTY -file "*dv/checkers/kap_corr_chk.sv" -match "*'reset_seen'"
lint_off -rule PINCONNECTEMPTY -file "*dv/checkers/kap_loop_chk.sv" -match "*'reset_seen'"
lint_off -rule PINCONNECTEMPTY -file "*dv/checkers/kap_axis_chk.sv" -match "*'reset_seen'"
lint_off -rule PINCONNECTEMPTY -file "*dv/checkers/kap_acq_chk.sv" -match "*'reset_seen'"
lint_off -rule PINCONNECTEMPTY -file "*dv/checkers/kap_cover_chk.sv" -match "*'reset_seen'"
lint_off -rule PINCONNECTEMPTY -file "*dv/checkers/kap_formal_fifo_chk.sv" -match "*'reset_seen'"
lint_off -rule PINCONNECTEMPTY -file "*dv/checkers/kap_formal_async_fifo_chk.sv" -match "*'reset_seen'"
lint_off -rule PINCONNECTEMPTY -file "*dv/checkers/kap_formal_sched_chk.sv" -match "*'reset_seen'"
lint_off -rule PINCONNECTEMPTY -file "*dv/checkers/kap_formal_commit_chk.sv" -match "*'reset_seen'"

// The reset gate's two flags start from their declared value on purpose: a random
// start could report a reset that never came. The capture checker's settle flag
// follows the same gate.
lint_off -rule PROCASSINIT -file "*dv/checkers/kap_reset_seen.sv" -match "*'seen'"
lint_off -rule PROCASSINIT -file "*dv/checkers/kap_reset_seen.sv" -match "*'checking'"
lint_off -rule PROCASSINIT -file "*dv/checkers/kap_acq_chk.sv" -match "*'settled'"

// A unit's checkers share one file, next to the checker the file is named after
lint_off -rule DECLFILENAME -file "*dv/checkers/kap_cgen_chk.sv" -match "*'kap_cgen_seek_chk'"
lint_off -rule DECLFILENAME -file "*dv/checkers/kap_corr_chk.sv" -match "*'kap_corr_next_chk'"
lint_off -rule DECLFILENAME -file "*dv/checkers/kap_loop_chk.sv" -match "*'kap_loop_sched_chk'"
lint_off -rule DECLFILENAME -file "*dv/checkers/kap_axil_chk.sv" -match "*'kap_host_regs_chk'"
lint_off -rule DECLFILENAME -file "*dv/checkers/kap_axis_chk.sv" -match "*'kap_meas_fifo_chk'"
lint_off -rule DECLFILENAME -file "*dv/checkers/kap_acq_chk.sv" -match "*'kap_acqfe_capture_chk'"

// Whole record beats, register words and update words come in, and only the fields
// a check needs are read
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/kap_top_chk.sv" -match "*'beat0'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/kap_top_chk.sv" -match "*'beat1'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/kap_top_chk.sv" -match "*'beat3'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/kap_cover_chk.sv" -match "*'beat0'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/kap_cover_chk.sv" -match "*'beat1'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/kap_cover_chk.sv" -match "*'write_data'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/kap_corr_chk.sv" -match "*'loop_upd_data'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/kap_loop_chk.sv" -match "*'loop_upd_data'*"

// Byte addresses of word registers, and block order compared on the block number
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/kap_cover_chk.sv" -match "*'write_addr'[1:0]"
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/kap_cover_chk.sv" -match "*'read_addr'[1:0]"
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/kap_top_chk.sv" -match "*'last_any_epoch'[2:0]"
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/kap_acq_chk.sv" -match "*'sp_blk_count'[47:3]"

// The checkers sample resets as data (a reset seen, a flag settled) beside the RTL's
// asynchronous use, and the FIFO checkers reset their own tracking from check_n
lint_off -rule SYNCASYNCNET -file "*rtl/kap_bbp.v" -match "*'rst_core_n'"
lint_off -rule SYNCASYNCNET -file "*rtl/common/kap_sync_rst.v" -match "*'kap_bbp.u_sync_rst_core.stage2'"
lint_off -rule SYNCASYNCNET -file "*rtl/common/kap_sync_rst.v" -match "*'kap_bbp.u_sp.u_fifo.u_wr_rst.stage2'"
lint_off -rule SYNCASYNCNET -file "*dv/checkers/kap_formal_fifo_chk.sv" -match "*u_kap_formal_fifo_chk.check_n'"

// The shadow queue of words written before a write-side reset is moved in the reset's
// own event, before any read at the next clock edge
lint_off -rule BLKSEQ -file "*dv/checkers/kap_async_fifo_chk.sv" -match "*'='*"
