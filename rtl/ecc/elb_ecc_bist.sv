// elb_ecc_bist: ECC boot self-test sequencer (doc/units/safety.rst, "ECC boot self-test").
// Function: on start_i runs NSTEP steps through the real encoder and decoder of elb_ecc: step s
//   encodes pattern s[3:2] (all zeros, all ones, 0xAA.., 0x55..) at a step-dependent address,
//   inverts in the coded burst nothing (s[1:0] = 0), one data bit (1), one check bit (2) or two
//   data bits of one beat (3), decodes it at the same address and compares: clean and single
//   errors must decode without UE to the pattern (single errors with CE, clean without), double
//   errors must decode as UE. The first mismatch pulses flt_o and sets fail_o with its step;
//   the sequence runs to the end either way; done_o is high from the end until the next start.
//   inj_i (BIST_CTRL.INJECT) also inverts bit 0 of every coded burst, so step 0 fails.
// Latency: 2 + DEC_LAT cycles per step (encode; the registered coded burst with the step's
//   error bits into the decoder; DEC_LAT decode stages, the last overlapping the compare):
//   with DEC_LAT = 2, 4 cycles per step and 64 cycles in all.
// Handshakes: start_i pulse; enc_valid_o / dec_valid_o drive the encoder and decoder inputs of
//   elb_ecc for one cycle each (active_o: elb_ecc takes them instead of its normal inputs).
module elb_ecc_bist #(
    parameter int unsigned DATA_W = 64,  // data bits per beat
    parameter int unsigned BEAT_W = 72,  // coded beat
    parameter int unsigned ADDR_W = 30,  // folded DRAM address
    parameter int unsigned DEC_LAT = 2,  // decoder input -> registered decode result
    localparam int unsigned NBEAT = elb_pkg::ELB_BURST_LEN,
    localparam int unsigned GRAN_BITS = DATA_W * NBEAT,
    localparam int unsigned BURST_W = BEAT_W * NBEAT
) (
    // Clock and reset
    input  logic                 clk,
    input  logic                 rst_n,
    // Start (init sequencer), result
    input  logic                 start_i,
    input  logic                 inj_i,        // self-test failure injection (level)
    output logic                 active_o,
    output logic                 done_o,
    output logic                 fail_o,
    output logic [          7:0] step_o,
    output logic                 flt_o,
    // Encoder input and its registered output
    output logic                 enc_valid_o,
    output logic [GRAN_BITS-1:0] enc_data_o,
    output logic [   ADDR_W-1:0] addr_o,
    input  logic [  BURST_W-1:0] enc_coded_i,
    // Decoder input and its registered result (class before the ECC enable)
    output logic                 dec_valid_o,
    output logic [  BURST_W-1:0] dec_data_o,
    input  logic                 dec_ce_i,
    input  logic                 dec_ue_i,
    input  logic [GRAN_BITS-1:0] dec_data_i
);

  localparam int unsigned NSTEP = 16;
  localparam int unsigned STEP_W = $clog2(NSTEP);
  localparam int unsigned BIT_W = $clog2(DATA_W);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_ENC,    // pattern into the encoder
    ST_DEC,    // registered coded burst with the error bits inverted into the decoder
    ST_WAIT,   // decode stages after the first
    ST_CHECK,  // decoded result registered: compare
    ST_DONE
  } state_e;

  if (DATA_W < 32 || BEAT_W <= DATA_W) begin : g_chk_w
    $error("elb_ecc_bist: unsupported beat widths");
  end
  if (DEC_LAT < 1 || DEC_LAT > 4) begin : g_chk_lat
    $error("elb_ecc_bist: DEC_LAT must be 1 to 4");
  end

  localparam int unsigned WAIT_W = 2;

  state_e state_q;
  logic [STEP_W-1:0] step_q;
  logic fail_q;
  logic [7:0] fail_step_q;
  logic flt_q;
  logic [WAIT_W-1:0] wait_q;

  // ------------------------------------------------------------------------------------------
  // Step contents (constants of the step number)
  // ------------------------------------------------------------------------------------------
  logic [1:0] kind;
  logic [1:0] pat;
  logic [2:0] beat;
  logic [BIT_W-1:0] bit0;
  logic [BIT_W-1:0] bit1;
  logic [BURST_W-1:0] err_mask;
  logic [GRAN_BITS-1:0] pattern;

  assign kind = step_q[1:0];
  assign pat  = step_q[STEP_W-1:2];
  assign beat = 3'(step_q);
  assign bit0 = BIT_W'(step_q * 5 + 3);
  assign bit1 = bit0 + 1'b1;

  always_comb begin
    case (pat)
      2'd0: pattern = '0;
      2'd1: pattern = '1;
      2'd2: pattern = {(GRAN_BITS / 2) {2'b10}};
      default: pattern = {(GRAN_BITS / 2) {2'b01}};
    endcase
  end

  always_comb begin
    err_mask = '0;
    case (kind)
      2'd1: err_mask[32'(beat)*BEAT_W+32'(bit0)] = 1'b1;
      2'd2: err_mask[32'(beat)*BEAT_W+DATA_W+32'(step_q[1:0]+step_q[3:2])] = 1'b1;
      2'd3: begin
        err_mask[32'(beat)*BEAT_W+32'(bit0)] = 1'b1;
        err_mask[32'(beat)*BEAT_W+32'(bit1)] = 1'b1;
      end
      default: ;
    endcase
  end

  // Expected result of the step.
  logic pass;

  always_comb begin
    case (kind)
      2'd0: pass = !dec_ce_i && !dec_ue_i && (dec_data_i == pattern);
      2'd3: pass = dec_ue_i && !dec_ce_i;
      default: pass = dec_ce_i && !dec_ue_i && (dec_data_i == pattern);
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // Sequence
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      step_q <= '0;
      fail_q <= 1'b0;
      fail_step_q <= '0;
      flt_q <= 1'b0;
      wait_q <= '0;
    end else begin
      flt_q <= 1'b0;
      case (state_q)
        ST_ENC:  state_q <= ST_DEC;
        ST_DEC: begin
          wait_q  <= WAIT_W'(DEC_LAT - 1);
          state_q <= (DEC_LAT == 1) ? ST_CHECK : ST_WAIT;
        end
        ST_WAIT: begin
          wait_q <= wait_q - WAIT_W'(1);
          if (wait_q == WAIT_W'(1)) begin
            state_q <= ST_CHECK;
          end
        end
        ST_CHECK: begin
          if (!pass && !fail_q) begin
            fail_q <= 1'b1;
            fail_step_q <= 8'(step_q);
            flt_q <= 1'b1;
          end
          step_q  <= step_q + 1'b1;
          state_q <= (32'(step_q) == NSTEP - 1) ? ST_DONE : ST_ENC;
        end
        default: ;
      endcase
      if (start_i) begin
        state_q <= ST_ENC;
        step_q <= '0;
        fail_q <= 1'b0;
        fail_step_q <= '0;
      end
    end
  end

  assign active_o = (state_q != ST_IDLE) && (state_q != ST_DONE);
  assign done_o = (state_q == ST_DONE);
  assign fail_o = fail_q;
  assign step_o = fail_step_q;
  assign flt_o = flt_q;
  assign enc_valid_o = (state_q == ST_ENC);
  assign enc_data_o = pattern;
  assign addr_o = ADDR_W'(32'(step_q) * 32'h2F1);
  assign dec_valid_o = (state_q == ST_DEC);
  // The registered coded burst of the encode cycle with the step's error bits inverted.
  assign dec_data_o = enc_coded_i ^ err_mask ^ BURST_W'(inj_i);

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> !active_o)
  else $error("elb_ecc_bist: start while the self-test runs");
`endif

endmodule : elb_ecc_bist
