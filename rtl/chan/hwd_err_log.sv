// =============================================================================
// hwd_err_log.sv : protocol error status, first error and count
// =============================================================================

module hwd_err_log
  import hwd_pkg::*;
#(
  parameter int unsigned NumSrc = NumErrSrc
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  err_evt_t   [NumSrc-1:0]         evt_i,
  input  logic       [NumErrClasses-1:0]  status_clear_i,
  input  logic                            count_clear_i,
  output logic       [NumErrClasses-1:0]  status_o,
  output logic                            first_valid_o,
  output err_class_e                      first_cls_o,
  output cqid_t                           first_cqid_o,
  output uqid_t                           first_uqid_o,
  output logic       [31:0]               count_o,
  output logic                            event_o
);

  `include "hwd_assert.svh"

  localparam int unsigned NumW = $clog2(NumSrc + 1);

  // ===========================================================================
  // Event register
  // ===========================================================================

  typedef struct packed {
    err_class_e cls;
    cqid_t      cqid;
    uqid_t      uqid;
  } err_rec_t;

  logic     [NumSrc-1:0] evt_valid_q;
  err_rec_t [NumSrc-1:0] evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumSrc; i++) begin
        evt_valid_q[i] <= evt_i[i].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < NumSrc; i++) begin
      evt_q[i] <= '{cls: evt_i[i].cls, cqid: evt_i[i].cqid, uqid: evt_i[i].uqid};
    end
  end

  // ===========================================================================
  // Classes, first source and event count
  // ===========================================================================

  logic [NumErrClasses-1:0] cls_set;
  err_class_e               evt_cls;
  cqid_t                    evt_cqid;
  uqid_t                    evt_uqid;
  logic     [NumW-1:0]      evt_num;

  always_comb begin
    cls_set   = '0;
    evt_cls   = ErrRspCqid;
    evt_cqid  = '0;
    evt_uqid  = '0;
    evt_num   = '0;
    for (int i = NumSrc - 1; i >= 0; i--) begin
      if (evt_valid_q[i]) begin
        cls_set[evt_q[i].cls] = 1'b1;
        evt_cls               = evt_q[i].cls;
        evt_cqid              = evt_q[i].cqid;
        evt_uqid              = evt_q[i].uqid;
        evt_num               = evt_num + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Status, first error and count
  // ===========================================================================

  logic [NumErrClasses-1:0] status_q;
  logic [NumErrClasses-1:0] status_kept;
  logic                     first_valid_q;
  err_class_e               first_cls_q;
  cqid_t                    first_cqid_q;
  uqid_t                    first_uqid_q;
  logic                     first_kept;
  logic                     capture;
  logic [NumW-1:0]          num_q;
  logic [31:0]              count_q;
  logic [31:0]              count_base;
  logic [32:0]              count_sum;

  // A clear that empties the status forgets the first error, and an error in
  // the same cycle becomes the new first one.
  assign status_kept = status_q & ~status_clear_i;
  assign first_kept  = first_valid_q && (status_kept != '0);
  assign capture     = (evt_valid_q != '0) && !first_kept;

  // The event count is registered before the 32-bit add to keep the two
  // carry chains in separate cycles.
  assign count_base = count_clear_i ? '0 : count_q;
  assign count_sum  = {1'b0, count_base} + 33'(num_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q      <= '0;
      first_valid_q <= 1'b0;
      first_cls_q   <= ErrRspCqid;
      first_cqid_q  <= '0;
      first_uqid_q  <= '0;
      num_q         <= '0;
      count_q       <= '0;
    end else begin
      status_q      <= status_kept | cls_set;
      first_valid_q <= first_kept || capture;
      if (capture) begin
        first_cls_q  <= evt_cls;
        first_cqid_q <= evt_cqid;
        first_uqid_q <= evt_uqid;
      end else if (!first_kept) begin
        first_cls_q  <= ErrRspCqid;
        first_cqid_q <= '0;
        first_uqid_q <= '0;
      end
      num_q   <= evt_num;
      count_q <= count_sum[32] ? '1 : count_sum[31:0];
    end
  end

  assign status_o      = status_q;
  assign first_valid_o = first_valid_q;
  assign first_cls_o   = first_cls_q;
  assign first_cqid_o  = first_cqid_q;
  assign first_uqid_o  = first_uqid_q;
  assign count_o       = count_q;

  assign event_o = (evt_valid_q != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar i = 0; i < NumSrc; i++) begin : g_evt_cls
    `HWD_ASSERT(a_evt_cls_range, evt_i[i].valid |-> 32'(evt_i[i].cls) < NumErrClasses, clk_i,
                rst_ni)
    `HWD_ASSERT_KNOWN(a_evt_valid_known, evt_i[i].valid, clk_i, rst_ni)
  end

  `HWD_ASSERT(a_first_with_status, first_valid_q |-> status_q != '0, clk_i, rst_ni)
  `HWD_ASSERT(a_status_with_first, status_q != '0 |-> first_valid_q, clk_i, rst_ni)

endmodule
