// =============================================================================
// hwd_bank_answer.sv : T2 answers to ports and snoop engine
// =============================================================================

module hwd_bank_answer
  import hwd_pkg::*;
  import hwd_pipe_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // stage T2 decision
  input  logic                         t2_valid_i,
  // an answer needs only the op's kind, port, line and slot
  // verilator lint_off UNUSEDSIGNAL
  input  pipe_op_t                     t2_op_i,
  // verilator lint_on UNUSEDSIGNAL
  input  t2_outcome_t                  outcome_i,
  input  snp_slot_t                    park_slot_i,
  input  vic_idx_t                     vic_idx_i,
  input  logic                         retire_valid_i,

  // port answers
  output logic        [NumPorts-1:0]   ack_valid_o,
  output bank_ack_t                    ack_o,
  output logic        [NumPorts-1:0]   done_valid_o,
  output bank_done_t                   done_o,
  output logic                         retry_kick_o,
  output logic                         credit_ret_valid_o,
  output port_t                        credit_ret_port_o,
  output logic                         refuse_valid_o,

  // snoop result
  output logic                         snp_result_valid_o,
  output snp_result_t                  snp_result_o,

  // victim buffer and flush
  input  logic                         vb_free_valid_i,
  input  logic                         vb_want_i,
  input  logic                         vb_release_valid_i,
  input  logic                         flush_active_i,
  output logic                         flush_new_o
);

  `include "hwd_assert.svh"

  // ===========================================================================
  // Acks and credits
  // ===========================================================================

  logic is_port;

  assign is_port = t2_valid_i && (t2_op_i.kind == OpPort);

  always_comb begin
    ack_valid_o = '0;
    if (is_port) begin
      ack_valid_o[t2_op_i.port] = 1'b1;
    end
  end

  assign ack_o = '{write: t2_op_i.write, refused: outcome_i.refuse, buf_idx: t2_op_i.buf_idx};

  assign refuse_valid_o     = is_port && outcome_i.refuse;
  assign credit_ret_valid_o = t2_valid_i && t2_op_i.credit && !outcome_i.line_out;
  assign credit_ret_port_o  = t2_op_i.port;

  // ===========================================================================
  // Snoop result
  // ===========================================================================

  assign snp_result_valid_o = outcome_i.snp_valid;
  assign snp_result_o = '{
    slot:        outcome_i.snp_answer ? park_slot_i : t2_op_i.slot,
    park:        outcome_i.snp_park,
    trk:         outcome_i.snp_answer ? t2_op_i.trk : outcome_i.head,
    rsp:         outcome_i.snp_rsp,
    data:        outcome_i.snp_data,
    from_victim: outcome_i.snp_victim,
    vic_idx:     vic_idx_i
  };

  // ===========================================================================
  // Done pulses through D1 and D2
  // ===========================================================================

  logic       done_d1_q;
  logic       done_d2_q;
  bank_done_t done_d1_data_q;
  port_t      done_d1_port_q;
  port_t      done_d2_port_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_d1_q <= 1'b0;
      done_d2_q <= 1'b0;
    end else begin
      done_d1_q <= outcome_i.done;
      done_d2_q <= done_d1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (outcome_i.done) begin
      done_d1_data_q <= '{write: t2_op_i.write, err: outcome_i.done_err, buf_idx: t2_op_i.buf_idx};
      done_d1_port_q <= t2_op_i.port;
    end
    if (done_d1_q) begin
      done_o         <= done_d1_data_q;
      done_d2_port_q <= done_d1_port_q;
    end
  end

  always_comb begin
    done_valid_o = '0;
    if (done_d2_q) begin
      done_valid_o[done_d2_port_q] = 1'b1;
    end
  end

  // ===========================================================================
  // Retry kick
  // ===========================================================================

  // The kick is held for two cycles so that a request refused in the cycle
  // after a release still sees one.
  logic kick_event;
  logic kick_event_q;
  logic kick_q;
  logic flush_active_q;
  logic want_wait_q;

  // A request refused while the free entries were offered to other banks
  // sees no release when every entry waits on its pull. The entry that the
  // buffer then holds for this bank kicks the retry instead.
  assign kick_event = retire_valid_i || outcome_i.busy_freed || vb_release_valid_i
                      || (flush_active_q && !flush_active_i)
                      || (want_wait_q && vb_free_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kick_event_q   <= 1'b0;
      kick_q         <= 1'b0;
      flush_active_q <= 1'b0;
      want_wait_q    <= 1'b0;
    end else begin
      kick_event_q   <= kick_event;
      kick_q         <= kick_event || kick_event_q;
      flush_active_q <= flush_active_i;
      if (vb_want_i) begin
        want_wait_q <= 1'b1;
      end else if (vb_free_valid_i) begin
        want_wait_q <= 1'b0;
      end
    end
  end

  assign flush_new_o  = !flush_active_q;
  assign retry_kick_o = kick_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HWD_ASSERT_ONEHOT0(a_ack_onehot, ack_valid_o, clk_i, rst_ni)
  `HWD_ASSERT_ONEHOT0(a_done_onehot, done_valid_o, clk_i, rst_ni)
  `HWD_ASSERT(a_snoop_result_at_t2, snp_result_valid_o |-> t2_valid_i, clk_i, rst_ni)
  `HWD_ASSERT(a_refuse_port_only, t2_valid_i && outcome_i.refuse |-> t2_op_i.kind == OpPort,
              clk_i, rst_ni)

endmodule
