// fv_fifo_sync: formal harness of the synchronous FIFO elb_fifo_sync for SymbiYosys
// (elb_fifo_sync.sby): DEPTH = 3 (not a power of two) in both output modes, registered and
// fall-through, side by side on the same free inputs. The FIFO's own assertions are the
// properties: count within 0..DEPTH, no write into a full or read from an empty FIFO, output
// valid held and payload stable until taken, and data order of a tracked word. The harness
// assumes reset in the first cycle and the input rule of the FIFO (valid held and payload stable
// until ready, unless flushed); flush and output ready are free.
module fv_fifo_sync (
    // Clock, reset, flush
    input logic       clk,
    input logic       rst_n,
    input logic       flush_i,
    // Input side
    input logic       in_valid_i,
    input logic [3:0] in_data_i,
    // Output sides
    input logic [1:0] out_ready_i
);
  localparam int unsigned DEPTH = 3;

  typedef logic [3:0] word_t;

  logic [1:0] in_ready;
  logic [1:0] out_valid;
  word_t [1:0] out_data;
  logic [1:0][1:0] count;
  logic first_q = 1'b1;  // formal only: the first cycle of the trace
  logic [1:0] stall_q;
  word_t data_q;

  // Previous cycle's stalls of the input side (one per FIFO) and its payload.
  always_ff @(posedge clk) begin
    first_q <= 1'b0;
    data_q  <= in_data_i;
    for (int f = 0; f < 2; f++) begin
      stall_q[f] <= rst_n && in_valid_i && !in_ready[f] && !flush_i;
    end
  end

  always_comb begin
    if (first_q) assume (!rst_n);
    if (|stall_q) assume (in_valid_i && (in_data_i == data_q));
  end

  for (genvar f = 0; f < 2; f++) begin : g_fifo
    elb_fifo_sync #(
        .T           (word_t),
        .DEPTH       (DEPTH),
        .FALL_THROUGH(f == 1)
    ) u_fifo (
        .clk        (clk),
        .rst_n      (rst_n),
        .flush_i    (flush_i),
        .in_valid_i (in_valid_i),
        .in_ready_o (in_ready[f]),
        .in_data_i  (in_data_i),
        .out_valid_o(out_valid[f]),
        .out_ready_i(out_ready_i[f]),
        .out_data_o (out_data[f]),
        .count_o    (count[f])
    );
  end

  logic unused_out;
  assign unused_out = ^{out_valid, out_data, count};
endmodule : fv_fifo_sync
