# M032: reset value of next_first in the front-end capture
#
# next_first is read only when a sample is not a restart, and first_block
# makes the first block after reset a restart, so the first sample that
# reaches an output loads next_first from the block count. Before that the
# reset value only rides along in the tags of invalid samples. The capture's
# data outputs mean nothing while acq_out_valid is low, so a small wrapper
# holds them at zero then, in both copies. The valid flag leaves the wrapper
# only inside out_first. next_first, the flags that decide when it is read,
# and the valid and first stages down to the output are left unmatched, so
# the proof sees them together, with all inputs free.
#
# sources: +incdir+rtl/include -f rtl/acq/kap_acq.f

[gold]
read_slang --top kap_acqfe_capture -f gold.f
read_verilog -sv <<EOT
module capture_env (
input wire clk_core,
input wire rst_core_n,
input wire sp_blk_acq_valid,
output wire acqfe_blk_ready,
input wire [63:0] sp_blk_data,
input wire [47:0] sp_blk_count,
input wire sp_blk_gap,
input wire sp_blk_gap_unknown,
input wire [3:0] sp_blk_era,
input wire [31:0] acq_cfg_if,
input wire [31:0] acq_cfg_rate,
input wire [3:0] acq_cfg_shift,
input wire acq_restart_req,
output wire [7:0] out_i,
output wire [7:0] out_q,
output wire out_restart,
output wire [48:0] out_first,
output wire [3:0] out_era
);
wire valid;
wire [7:0] data_i;
wire [7:0] data_q;
wire restart;
wire [47:0] first;
wire [3:0] era;
kap_acqfe_capture u_capture (
.clk_core(clk_core),
.rst_core_n(rst_core_n),
.sp_blk_acq_valid(sp_blk_acq_valid),
.acqfe_blk_ready(acqfe_blk_ready),
.sp_blk_data(sp_blk_data),
.sp_blk_count(sp_blk_count),
.sp_blk_gap(sp_blk_gap),
.sp_blk_gap_unknown(sp_blk_gap_unknown),
.sp_blk_era(sp_blk_era),
.acq_cfg_if(acq_cfg_if),
.acq_cfg_rate(acq_cfg_rate),
.acq_cfg_shift(acq_cfg_shift),
.acq_restart_req(acq_restart_req),
.acq_out_valid(valid),
.acq_out_i(data_i),
.acq_out_q(data_q),
.acq_out_restart(restart),
.acq_out_first(first),
.acq_out_era(era)
);
assign out_i = valid ? data_i : 8'd0;
assign out_q = valid ? data_q : 8'd0;
assign out_restart = valid && restart;
assign out_first = {valid, valid ? first : 48'd0};
assign out_era = valid ? era : 4'd0;
endmodule
EOT

[gate]
read_slang --top kap_acqfe_capture -f gate.f
read_verilog -sv <<EOT
module capture_env (
input wire clk_core,
input wire rst_core_n,
input wire sp_blk_acq_valid,
output wire acqfe_blk_ready,
input wire [63:0] sp_blk_data,
input wire [47:0] sp_blk_count,
input wire sp_blk_gap,
input wire sp_blk_gap_unknown,
input wire [3:0] sp_blk_era,
input wire [31:0] acq_cfg_if,
input wire [31:0] acq_cfg_rate,
input wire [3:0] acq_cfg_shift,
input wire acq_restart_req,
output wire [7:0] out_i,
output wire [7:0] out_q,
output wire out_restart,
output wire [48:0] out_first,
output wire [3:0] out_era
);
wire valid;
wire [7:0] data_i;
wire [7:0] data_q;
wire restart;
wire [47:0] first;
wire [3:0] era;
kap_acqfe_capture u_capture (
.clk_core(clk_core),
.rst_core_n(rst_core_n),
.sp_blk_acq_valid(sp_blk_acq_valid),
.acqfe_blk_ready(acqfe_blk_ready),
.sp_blk_data(sp_blk_data),
.sp_blk_count(sp_blk_count),
.sp_blk_gap(sp_blk_gap),
.sp_blk_gap_unknown(sp_blk_gap_unknown),
.sp_blk_era(sp_blk_era),
.acq_cfg_if(acq_cfg_if),
.acq_cfg_rate(acq_cfg_rate),
.acq_cfg_shift(acq_cfg_shift),
.acq_restart_req(acq_restart_req),
.acq_out_valid(valid),
.acq_out_i(data_i),
.acq_out_q(data_q),
.acq_out_restart(restart),
.acq_out_first(first),
.acq_out_era(era)
);
assign out_i = valid ? data_i : 8'd0;
assign out_q = valid ? data_q : 8'd0;
assign out_restart = valid && restart;
assign out_first = {valid, valid ? first : 48'd0};
assign out_era = valid ? era : 4'd0;
endmodule
EOT

[script]
hierarchy -top capture_env
prep -top capture_env
flatten
# The X propagation of the PDR strategy takes no memory cells, so the sine
# and cosine tables become flops.
memory_map
opt_clean

[match capture_env]
gold-nomatch u_capture.next_first
gold-nomatch u_capture.first_now
gold-nomatch u_capture.restart_sample
gold-nomatch u_capture.restart_block
gold-nomatch u_capture.first_block
gold-nomatch u_capture.ser_busy
gold-nomatch u_capture.ser_restart
gold-nomatch u_capture.ser_restart_lane0
gold-nomatch u_capture.emit_valid_s0
gold-nomatch u_capture.emit_tag_s0
gold-nomatch u_capture.u_wipe.acq_in_valid
gold-nomatch u_capture.u_wipe.acq_in_tag
gold-nomatch u_capture.u_wipe.valid_s1
gold-nomatch u_capture.u_wipe.tag_s1
gold-nomatch u_capture.u_wipe.valid_s2
gold-nomatch u_capture.u_wipe.tag_s2
gold-nomatch u_capture.u_wipe.acq_out_valid
gold-nomatch u_capture.u_wipe.acq_out_tag
gold-nomatch u_capture.rot_valid
gold-nomatch u_capture.rot_tag
gold-nomatch u_capture.dump_valid_s4
gold-nomatch u_capture.dump_first_s4
gold-nomatch u_capture.round_valid_s5
gold-nomatch u_capture.round_first_s5
gold-nomatch u_capture.acq_out_valid
gold-nomatch u_capture.acq_out_first
gold-nomatch valid
gold-nomatch first

[collect *]
join *

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
