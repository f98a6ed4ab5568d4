// =============================================================================
// hwd_fifo_chk.sv : FIFO against a reference queue
// =============================================================================

module hwd_fifo_chk #(
  parameter  int unsigned Depth  = 4,
  parameter  int unsigned Width  = 2,
  localparam int unsigned CountW = $clog2(Depth + 1)
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             push_valid_i,
  input  logic [Width-1:0] push_i,
  input  logic             pop_ready_i
);

  logic              push_ready;
  logic              pop_valid;
  logic [Width-1:0]  pop_data;
  logic [CountW-1:0] count;

  hwd_fifo #(
    .Depth (Depth),
    .T     (logic [Width-1:0])
  ) u_dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_valid_i (push_valid_i),
    .push_ready_o (push_ready),
    .push_i       (push_i),
    .pop_valid_o  (pop_valid),
    .pop_ready_i  (pop_ready_i),
    .pop_o        (pop_data),
    .count_o      (count)
  );

  // ===========================================================================
  // Reset at start
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb if (first_q) assume (!rst_ni);

  // ===========================================================================
  // Reference queue
  // ===========================================================================

  logic [Width-1:0] queue_q [Depth];
  int unsigned      size_q;
  logic             push;
  logic             pop;

  assign push = push_valid_i && (size_q < Depth);
  assign pop  = pop_ready_i && (size_q != 0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      size_q <= 0;
    end else begin
      size_q <= size_q + 32'(push) - 32'(pop);
    end
  end

  // shift out at the head, write at the tail
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Depth; i++) begin
      if (pop) begin
        queue_q[i] <= (i + 1 < Depth) ? queue_q[i+1] : queue_q[i];
      end
    end
    if (push) begin
      queue_q[pop ? size_q - 1 : size_q] <= push_i;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_ni) begin
      assert (32'(count) == size_q);
      assert (push_ready == (size_q < Depth));
      assert (pop_valid == (size_q != 0));
      assert (!(size_q != 0) || (pop_data == queue_q[0]));
    end
  end

endmodule
