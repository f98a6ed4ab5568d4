// =============================================================================
// hwd_flush.sv : flush-all and flush-by-range set walker
// =============================================================================

module hwd_flush
  import hwd_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // control
  input  logic                         start_i,
  input  logic                         all_i,
  input  line_addr_t                   base_i,
  input  line_addr_t                   limit_i,
  output logic                         busy_o,
  output logic                         done_o,

  // bank pipelines
  output flush_range_t                 flush_o,
  output logic          [NumBanks-1:0] flush_valid_o,
  input  logic          [NumBanks-1:0] flush_ready_i,
  output set_t          [NumBanks-1:0] flush_set_o,
  input  logic          [NumBanks-1:0] flush_result_valid_i,
  input  flush_result_t [NumBanks-1:0] flush_result_i,

  // in-range work still live
  input  logic          [NumBanks-1:0] trk_inrange_i,
  input  logic                         vb_inrange_i
);

  `include "hwd_assert.svh"

  // The in-range flags of the slices and the victim buffer trail a T2 result
  // by up to two registers, so done waits for the quiet state to hold this
  // many cycles in a row.
  localparam int unsigned SettleCycles = 3;
  localparam int unsigned SettleW      = $clog2(SettleCycles + 1);

  // ===========================================================================
  // Range register
  // ===========================================================================

  flush_range_t range_q;
  logic         launch;
  logic         empty;
  logic         start;
  logic         finish;

  // A range with base above limit holds no line, so it is done without a walk.
  assign launch = start_i && !range_q.active;
  assign empty  = !all_i && (base_i > limit_i);
  assign start  = launch && !empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_q <= '0;
    end else if (start) begin
      range_q.active <= 1'b1;
      range_q.all    <= all_i;
      range_q.base   <= base_i;
      range_q.limit  <= limit_i;
    end else if (finish) begin
      range_q.active <= 1'b0;
    end
  end

  assign flush_o = range_q;
  assign busy_o  = range_q.active;

  // ===========================================================================
  // Set walk, one op in flight per bank
  // ===========================================================================

  // Per-bank state is declared outside the generate block, because the
  // simulator keeps one sampled history for $stable across all iterations of
  // a signal declared inside it.
  logic [NumBanks-1:0][NumSets-1:0] clean_q;
  set_t [NumBanks-1:0]              ptr_q;
  logic [NumBanks-1:0]              offer_q;
  set_t [NumBanks-1:0]              set_q;
  logic [NumBanks-1:0]              wait_q;
  logic [NumBanks-1:0]              bank_clean;
  logic [NumBanks-1:0]              ptr_clean;
  logic [NumBanks-1:0]              load;
  logic [NumBanks-1:0]              advance;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    assign bank_clean[b] = &clean_q[b];
    assign ptr_clean[b]  = clean_q[b][ptr_q[b]];
    assign load[b]       = range_q.active && !offer_q[b] && !wait_q[b] && !ptr_clean[b];

    // A set that comes back not clean is offered again only after the pointer
    // has passed every other set, so a busy line does not take every slot.
    assign advance[b] = range_q.active && !bank_clean[b] && (ptr_clean[b] || load[b]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        clean_q[b] <= '0;
        ptr_q[b]   <= '0;
        offer_q[b] <= 1'b0;
        wait_q[b]  <= 1'b0;
      end else if (start) begin
        clean_q[b] <= '0;
        ptr_q[b]   <= '0;
        offer_q[b] <= 1'b0;
        wait_q[b]  <= 1'b0;
      end else begin
        if (flush_result_valid_i[b]) begin
          clean_q[b][flush_result_i[b].set] <= flush_result_i[b].clean;
        end

        if (advance[b]) begin
          ptr_q[b] <= ptr_q[b] + 1'b1;
        end

        if (load[b]) begin
          offer_q[b] <= 1'b1;
        end else if (flush_ready_i[b]) begin
          offer_q[b] <= 1'b0;
        end

        if (offer_q[b] && flush_ready_i[b]) begin
          wait_q[b] <= 1'b1;
        end else if (flush_result_valid_i[b]) begin
          wait_q[b] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (load[b]) begin
        set_q[b] <= ptr_q[b];
      end
    end

    `HWD_ASSERT_STABLE(a_offer_stable, offer_q[b], flush_ready_i[b], set_q[b], clk_i, rst_ni)
    `HWD_ASSERT(a_result_expected, flush_result_valid_i[b] |-> wait_q[b], clk_i, rst_ni)
    `HWD_ASSERT(a_result_set, flush_result_valid_i[b] |-> flush_result_i[b].set == set_q[b],
                clk_i, rst_ni)
    `HWD_ASSERT(a_one_in_flight, !(offer_q[b] && wait_q[b]), clk_i, rst_ni)
  end

  assign flush_valid_o = offer_q;
  assign flush_set_o   = set_q;

  // ===========================================================================
  // Completion
  // ===========================================================================

  logic               all_clean_q;
  logic               quiet;
  logic [SettleW-1:0] settle_q;

  assign quiet  = range_q.active && all_clean_q && (trk_inrange_i == '0) && !vb_inrange_i;
  assign finish = quiet && (settle_q == SettleW'(SettleCycles - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      all_clean_q <= 1'b0;
      settle_q    <= '0;
    end else begin
      all_clean_q <= range_q.active && !start && (&bank_clean);
      if (!quiet || finish) begin
        settle_q <= '0;
      end else begin
        settle_q <= settle_q + 1'b1;
      end
    end
  end

  // Done is raised in the cycle before busy falls, so the status register
  // sets its done bit at the same edge.
  assign done_o = finish || (launch && empty);

  `HWD_ASSERT(a_walk_only_when_busy, flush_valid_o != '0 |-> range_q.active, clk_i, rst_ni)
  `HWD_ASSERT(a_done_ends_busy, done_o |=> !busy_o, clk_i, rst_ni)

endmodule
