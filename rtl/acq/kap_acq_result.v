// Per-code result: takes the coarse result of a code, reads the code's table
// entry, runs the ratio test as a 16-step shift-and-add, hands a detected code
// to the fine stage and pushes the finished entry, waiting while the result
// queue is full. One coarse result can wait while another is processed.
module kap_acq_result #(
    parameter HAS_FINE_FREQ = 1
) (
    clk_core,
    rst_core_n,
    acq_coarse_valid,
    acq_coarse,
    acq_ts,
    acq_era,
    acq_tag,
    acq_ef,
    acq_thr,
    acq_fine_en,
    acq_abort,
    acq_tbl_req,
    acq_tbl_addr,
    acq_tbl_gnt,
    acq_tbl_data,
    acq_fine_start,
    acq_fine_entry,
    acq_fine_tau,
    acq_fine_word,
    acq_fine_kill,
    acq_fine_busy,
    acq_fine_done,
    acq_fine_bin,
    acq_res_push,
    acq_res_data,
    acq_res_full,
    acq_code_finished,
    acq_idle,
    acq_wait_queue
);

  // Each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "kap_acq.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PROD_W = ACQ_MAG_W + ACQ_THR_W;
  localparam PART_W = PROD_W / 3;
  localparam STEP_W = 4;
  localparam [STEP_W-1:0] STEP_LAST = 4'd15;
  localparam V_W = ACQ_IDX_W + ACQ_LFSR_W;

  input wire clk_core;
  input wire rst_core_n;
  input wire acq_coarse_valid;
  input wire [ACQ_CR_W-1:0] acq_coarse;
  input wire [ACQ_COUNT_W-1:0] acq_ts;
  input wire [ACQ_ERA_W-1:0] acq_era;
  input wire [ACQ_TAG_W-1:0] acq_tag;
  input wire [ACQ_EXP_W-1:0] acq_ef;
  input wire [ACQ_THR_W-1:0] acq_thr;
  input wire acq_fine_en;
  input wire acq_abort;
  output wire acq_tbl_req;
  output wire [ACQ_CODE_W-1:0] acq_tbl_addr;
  input wire acq_tbl_gnt;
  input wire [ACQ_TBL_W-1:0] acq_tbl_data;
  output reg acq_fine_start;
  output wire [ACQ_TBL_W-1:0] acq_fine_entry;
  output wire [ACQ_IDX_W-1:0] acq_fine_tau;
  output wire [ACQ_PHASE_W-1:0] acq_fine_word;
  output reg acq_fine_kill;
  input wire acq_fine_busy;
  input wire acq_fine_done;
  input wire [ACQ_FINE_BIN_W-1:0] acq_fine_bin;
  output wire acq_res_push;
  output wire [ACQ_RES_W-1:0] acq_res_data;
  input wire acq_res_full;
  output reg acq_code_finished;
  output wire acq_idle;
  output wire acq_wait_queue;

  reg [ACQ_RES_STATE_W-1:0] state;
  reg hold_valid;
  reg [ACQ_CR_W-1:0] hold;
  reg [ACQ_CR_W-1:0] coarse;
  reg table_wait;
  reg [ACQ_TBL_W-1:0] entry;
  reg [STEP_W-1:0] step;
  reg [PROD_W-1:0] product;
  reg peak_present;
  reg detected;
  reg fine_ran;
  reg [ACQ_FINE_BIN_W-1:0] fine_bin;
  reg [ACQ_PHASE_W-1:0] doppler;
  reg [ACQ_LFSR_W-1:0] chip;
  reg [ACQ_FRAC_KEEP-1:0] frac;

  wire [ACQ_CODE_W-1:0] code;
  wire [ACQ_MAG_W-1:0] peak;
  wire [ACQ_MAG_W-1:0] second;
  wire [ACQ_IDX_W-1:0] tau;
  wire [ACQ_PHASE_W-1:0] word;
  wire [PROD_W-1:0] addend;
  wire [PROD_W-1:0] peak_scaled;
  wire [PROD_W-1:0] product_doubled;
  wire [PART_W:0] product_low;
  wire [PART_W:0] product_mid;
  wire [PART_W:0] product_mid_carry;
  wire [PART_W:0] product_mid_sum;
  wire [PART_W-1:0] product_high;
  wire [PART_W-1:0] product_high_carry;
  wire [ACQ_IDX_W-1:0] phase_sample;
  wire [V_W-1:0] phase_wide;
  wire [V_W-1:0] phase_value;
  wire passes;
  wire fine_wanted;
  wire [ACQ_PHASE_W-1:0] fine_offset;

  assign code = coarse[CR_CODE_LSB+:ACQ_CODE_W];
  assign peak = coarse[CR_PEAK_LSB+:ACQ_MAG_W];
  assign second = coarse[CR_SECOND_LSB+:ACQ_MAG_W];
  assign tau = coarse[CR_TAU_LSB+:ACQ_IDX_W];
  assign word = coarse[CR_WORD_LSB+:ACQ_PHASE_W];

  // Threshold times second, most significant bit first
  assign addend = acq_thr[STEP_LAST-step] ? {{ACQ_THR_W{1'b0}}, second} : {PROD_W{1'b0}};
  assign peak_scaled = {{(ACQ_THR_W - 8) {1'b0}}, peak, 8'd0};

  // The ratio step adds three 16-bit parts, the upper two carry-selected,
  // because synthesis built the whole 48-bit sum as one ripple chain that
  // missed the clock
  assign product_doubled = {product[PROD_W-2:0], 1'b0};
  assign product_low = {1'b0, product_doubled[PART_W-1:0]} + {1'b0, addend[PART_W-1:0]};
  assign product_mid = {1'b0, product_doubled[2*PART_W-1:PART_W]} +
      {1'b0, addend[2*PART_W-1:PART_W]};
  assign product_mid_carry = {1'b0, product_doubled[2*PART_W-1:PART_W]} +
      {1'b0, addend[2*PART_W-1:PART_W]} + 1'b1;
  assign product_mid_sum = product_low[PART_W] ? product_mid_carry : product_mid;
  assign product_high = product_doubled[PROD_W-1:2*PART_W] + addend[PROD_W-1:2*PART_W];
  assign product_high_carry = product_doubled[PROD_W-1:2*PART_W] + addend[PROD_W-1:2*PART_W] + 1'b1;

  // Code phase at T_s: q = -tau, v = q x L with L = 2^n - 1
  assign phase_sample = {ACQ_IDX_W{1'b0}} - tau;
  assign phase_wide = {{ACQ_LFSR_W{1'b0}}, phase_sample};
  assign phase_value = (entry[TB_MODE_BIT] ? (phase_wide << (ACQ_LFSR_W - 1)) :
      (phase_wide << ACQ_LFSR_W)) - phase_wide;

  // A snapshot without energy has PEAK and SECOND both 0, and the ratio test
  // alone would pass it. The zero test on PEAK is registered while the ratio
  // runs, so only one gate follows the compare.
  assign passes = peak_present && (peak_scaled >= product);

  assign fine_wanted = (HAS_FINE_FREQ != 0) && acq_fine_en;
  assign fine_offset = {
    {(ACQ_PHASE_W - ACQ_FINE_BIN_W - ACQ_FINE_STEP_LSB) {acq_fine_bin[ACQ_FINE_BIN_W-1]}},
    acq_fine_bin,
    {ACQ_FINE_STEP_LSB{1'b0}}
  };

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      state <= ACQ_RES_IDLE;
      hold_valid <= 1'b0;
      hold <= {ACQ_CR_W{1'b0}};
      coarse <= {ACQ_CR_W{1'b0}};
      table_wait <= 1'b0;
      entry <= {ACQ_TBL_W{1'b0}};
      step <= {STEP_W{1'b0}};
      product <= {PROD_W{1'b0}};
      peak_present <= 1'b0;
      detected <= 1'b0;
      fine_ran <= 1'b0;
      fine_bin <= {ACQ_FINE_BIN_W{1'b0}};
      doppler <= {ACQ_PHASE_W{1'b0}};
      chip <= {ACQ_LFSR_W{1'b0}};
      frac <= {ACQ_FRAC_KEEP{1'b0}};
      acq_fine_start <= 1'b0;
      acq_fine_kill <= 1'b0;
      acq_code_finished <= 1'b0;
    end else begin
      acq_fine_start <= 1'b0;
      acq_fine_kill <= 1'b0;
      acq_code_finished <= 1'b0;
      if (acq_abort) begin
        state <= ACQ_RES_IDLE;
        hold_valid <= 1'b0;
        table_wait <= 1'b0;
        acq_fine_kill <= acq_fine_busy;
      end else begin
        if (acq_coarse_valid) begin
          hold_valid <= 1'b1;
          hold <= acq_coarse;
        end
        case (state)
          ACQ_RES_IDLE: begin
            if (hold_valid) begin
              coarse <= hold;
              if (!acq_coarse_valid) begin
                hold_valid <= 1'b0;
              end
              state <= ACQ_RES_TABLE;
            end
          end
          ACQ_RES_TABLE: begin
            table_wait <= acq_tbl_gnt;
            if (table_wait) begin
              entry <= acq_tbl_data;
              step <= {STEP_W{1'b0}};
              product <= {PROD_W{1'b0}};
              peak_present <= (peak != {ACQ_MAG_W{1'b0}});
              state <= ACQ_RES_RATIO;
            end
          end
          ACQ_RES_RATIO: begin
            product <= {
              product_mid_sum[PART_W] ? product_high_carry : product_high,
              product_mid_sum[PART_W-1:0],
              product_low[PART_W-1:0]
            };
            step <= step + 1'b1;
            if (step == STEP_LAST) begin
              chip <= phase_value[V_W-1:ACQ_IDX_W];
              frac <= phase_value[ACQ_IDX_W-1:0];
              fine_ran <= 1'b0;
              fine_bin <= {ACQ_FINE_BIN_W{1'b0}};
              doppler <= word;
              state <= ACQ_RES_FINE;
            end
          end
          ACQ_RES_FINE: begin
            if (!fine_ran) begin
              detected <= passes;
              if (fine_wanted && passes) begin
                fine_ran <= 1'b1;
                acq_fine_start <= 1'b1;
              end else begin
                state <= ACQ_RES_PUSH;
              end
            end else if (acq_fine_done) begin
              fine_bin <= acq_fine_bin;
              doppler <= word + fine_offset;
              state <= ACQ_RES_PUSH;
            end
          end
          default: begin
            if (!acq_res_full) begin
              acq_code_finished <= 1'b1;
              state <= ACQ_RES_IDLE;
            end
          end
        endcase
      end
    end
  end

  assign acq_tbl_req = (state == ACQ_RES_TABLE) && !table_wait;
  assign acq_tbl_addr = code;
  assign acq_fine_entry = entry;
  assign acq_fine_tau = tau;
  assign acq_fine_word = word;
  assign acq_res_push = (state == ACQ_RES_PUSH) && !acq_res_full && !acq_abort;
  assign acq_idle = (state == ACQ_RES_IDLE) && !hold_valid;
  assign acq_wait_queue = (state == ACQ_RES_PUSH) && acq_res_full;

  // Result entry
  assign acq_res_data[RS_DETECT_BIT] = detected;
  assign acq_res_data[RS_FINE_BIT] = fine_ran;
  assign acq_res_data[RS_ERA_LSB+:ACQ_ERA_W] = acq_era;
  assign acq_res_data[RS_CODE_LSB+:ACQ_CODE_W] = code;
  assign acq_res_data[RS_BIN_LSB+:ACQ_CODE_W] = coarse[CR_BIN_LSB+:ACQ_CODE_W];
  assign acq_res_data[RS_TAG_LSB+:ACQ_TAG_W] = acq_tag;
  assign acq_res_data[RS_TS_LSB+:ACQ_COUNT_W] = acq_ts;
  assign acq_res_data[RS_CHIP_LSB+:ACQ_LFSR_W] = chip;
  assign acq_res_data[RS_FRAC_LSB+:ACQ_FRAC_KEEP] = frac;
  assign acq_res_data[RS_DOPP_LSB+:ACQ_PHASE_W] = doppler;
  assign acq_res_data[RS_PEAK_LSB+:ACQ_MAG_W] = peak;
  assign acq_res_data[RS_SECOND_LSB+:ACQ_MAG_W] = second;
  assign acq_res_data[RS_TAU_LSB+:ACQ_IDX_W] = tau;
  assign acq_res_data[RS_EC_LSB+:ACQ_EXP_W] = coarse[CR_EC_LSB+:ACQ_EXP_W];
  assign acq_res_data[RS_KF_LSB+:ACQ_FINE_BIN_W] = fine_bin;
  assign acq_res_data[RS_EF_LSB+:ACQ_EXP_W] = acq_ef;

endmodule
