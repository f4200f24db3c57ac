// elb_cmd_order: the pairwise order of the command pick over N bank requests, in two parts.
// Function: stage 1 registers, for banks b < c, "b ahead of c by the keys" and "keys equal" from
//   the order keys of the requests being registered in the bank machines: a request that serves a
//   candidate (real_i) is ahead of a policy precharge; among real requests a victim-refresh
//   request (vic_i) first, then top_i (a read of class HIGH or REG), then hp_i, then the older
//   ts_i (b older when (ts_b - ts_c) mod 2**AGE_W >= 2**(AGE_W-1)). Stage 2 applies the command
//   type (type_i of the registered requests: PRE 3 > ACT 2 > RD 1 > WR 0) to equal keys, then
//   the lower index: ahead_o[b][c] = ahead_q | (equal_q & type_b >= type_c), and ahead_o[c][b]
//   its complement, so the order is antisymmetric and at most one request is ahead of all
//   others; ahead_o[b][b] = 1.
//   Top run guard: after elb_pkg::ELB_TOP_RUN_CMD consecutive column grants (col_win_i) of top
//   requests while a column request that is not top was eligible (col_elig_i), top_i is ignored
//   until a column grant of another request.
// Latency: the keys of cycle q shape ahead_o in q + 1 with the types of the requests shown in
//   q + 1 (registered in q). The order flops are datapath (no reset, loaded every cycle); the
//   scheduler reads them only for requests whose valid bit, which is reset, is set.
// Depth: stage 1 an AGE_W-bit subtract and a compare per pair; stage 2 a 2-bit compare and an
//   AND-OR per pair. Handshakes: none.
module elb_cmd_order #(
    parameter int unsigned N = 32,
    parameter int unsigned AGE_W = 12
) (
    // Clock and reset
    input  logic                    clk,
    input  logic                    rst_n,
    // Stage 1: order keys of the requests registered at the end of this cycle
    input  logic [N-1:0]            real_i,
    input  logic [N-1:0]            vic_i,
    input  logic [N-1:0]            top_i,
    input  logic [N-1:0]            hp_i,
    input  logic [N-1:0][AGE_W-1:0] ts_i,
    // Stage 2: command types of the registered requests
    input  logic [N-1:0][      1:0] type_i,
    // Stage 2 of the registered requests: column grant, eligible column requests
    input  logic [N-1:0]            col_win_i,
    input  logic [N-1:0]            col_elig_i,
    // Order of the registered requests: ahead_o[b][c] = request b is ahead of request c
    output logic [N-1:0][    N-1:0] ahead_o
);

  if ((N < 1) || (AGE_W < 2)) begin : g_chk_param
    $error("elb_cmd_order: N must be >= 1 and AGE_W >= 2");
  end

  // ------------------------------------------------------------------------------------------
  // Top run guard: top_q is the key of each registered request (computed with it in the cycle
  // before); the run counts the column grants of top requests made while another column
  // request was eligible, and a column grant of another request ends it.
  // ------------------------------------------------------------------------------------------
  localparam int unsigned TOP_RUN = elb_pkg::ELB_TOP_RUN_CMD;
  localparam int unsigned TOP_RUN_W = $clog2(TOP_RUN + 1);

  logic [N-1:0] top_q;
  logic [N-1:0] top_key;
  logic [TOP_RUN_W-1:0] run_q;
  logic [TOP_RUN_W-1:0] run_d;
  logic top_off;
  logic top_gnt;
  logic oth_wait;

  assign top_off  = (run_q == TOP_RUN_W'(TOP_RUN));
  assign top_key  = top_i & ~{N{top_off}};
  assign top_gnt  = (col_win_i & top_q) != '0;
  assign oth_wait = (col_elig_i & ~top_q) != '0;

  always_comb begin
    run_d = run_q;
    if ((col_win_i != '0) && !top_gnt) begin
      run_d = '0;
    end else if (top_gnt && oth_wait && !top_off) begin
      run_d = run_q + TOP_RUN_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_q <= '0;
      run_q <= '0;
    end else begin
      top_q <= top_i;
      run_q <= run_d;
    end
  end

  for (genvar b = 0; b < N; b++) begin : g_row
    assign ahead_o[b][b] = 1'b1;
    for (genvar c = b + 1; c < N; c++) begin : g_col
      logic [AGE_W-1:0] ts_diff;
      logic key_first;
      logic key_equal;
      logic key_first_q;
      logic key_equal_q;

      assign ts_diff = ts_i[b] - ts_i[c];

      // Stage 1: real, then victim refresh, then top, then hp, then age; policy precharges
      // (real = 0) are equal among themselves.
      always_comb begin
        key_first = 1'b0;
        key_equal = 1'b0;
        if (real_i[b] != real_i[c]) begin
          key_first = real_i[b];
        end else if (!real_i[b]) begin
          key_equal = 1'b1;
        end else if (vic_i[b] != vic_i[c]) begin
          key_first = vic_i[b];
        end else if (top_key[b] != top_key[c]) begin
          key_first = top_key[b];
        end else if (hp_i[b] != hp_i[c]) begin
          key_first = hp_i[b];
        end else if (ts_i[b] != ts_i[c]) begin
          key_first = ts_diff[AGE_W-1];
        end else begin
          key_equal = 1'b1;
        end
      end

      always_ff @(posedge clk) begin
        key_first_q <= key_first;
        key_equal_q <= key_equal;
      end

      // Stage 2: the type of the registered commands, then the lower index.
      assign ahead_o[b][c] = key_first_q || (key_equal_q && (type_i[b] >= type_i[c]));
      assign ahead_o[c][b] = !ahead_o[b][c];
    end
  end

`ifndef SYNTHESIS
  a_top_run_range :
  assert property (@(posedge clk) disable iff (!rst_n) run_q <= TOP_RUN_W'(TOP_RUN))
  else $error("elb_cmd_order: top run counter above its limit");

  a_col_win_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(col_win_i))
  else $error("elb_cmd_order: column grant not one-hot");
`endif

endmodule : elb_cmd_order
