// =============================================================================
// hwd_regs.sv : APB register block and interrupt
// =============================================================================

module hwd_regs
  import hwd_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,

  // APB
  input  logic                                   apb_psel_i,
  input  logic                                   apb_penable_i,
  input  logic                                   apb_pwrite_i,
  input  logic       [ApbAddrW-1:0]              apb_paddr_i,
  input  logic       [31:0]                      apb_pwdata_i,
  output logic       [31:0]                      apb_prdata_o,
  output logic                                   apb_pready_o,
  output logic                                   apb_pslverr_o,
  output logic                                   irq_o,

  // port control
  output logic       [NumPorts-1:0]              own_read_o,

  // status
  input  logic                                   init_done_i,
  input  logic       [NumBanks-1:0][TrkIdxW:0]   trk_live_i,
  input  logic       [SnpSlotW:0]                snp_live_i,
  input  logic       [VicIdxW:0]                 vb_live_i,

  // flush engine
  input  logic                                   flush_busy_i,
  input  logic                                   flush_done_i,
  output logic                                   flush_start_o,
  output logic                                   flush_all_o,
  output line_addr_t                             flush_base_o,
  output line_addr_t                             flush_limit_o,

  // error log
  input  logic       [NumErrClasses-1:0]         err_status_i,
  input  logic                                   err_first_valid_i,
  input  err_class_e                             err_first_cls_i,
  input  cqid_t                                  err_first_cqid_i,
  input  uqid_t                                  err_first_uqid_i,
  input  logic       [31:0]                      err_count_i,
  input  logic                                   err_event_i,
  output logic       [NumErrClasses-1:0]         err_status_clear_o,
  output logic                                   err_count_clear_o
);

  `include "hwd_assert.svh"

  localparam int unsigned AddrHiW   = AddrW - 32;
  localparam int unsigned AddrLoW   = 32 - LineOffW;
  localparam int unsigned OccTrkW   = TrkIdxW + 1 + BankW;
  localparam int unsigned NumIrq    = 2;
  localparam int unsigned ErrClassW = $bits(err_class_e);

  // field positions
  localparam int unsigned StatusInit  = 0;
  localparam int unsigned StatusFlush = 1;
  localparam int unsigned StatusErr   = 2;
  localparam int unsigned VbLiveLsb   = 16;
  localparam int unsigned CtrlStart   = 0;
  localparam int unsigned CtrlAll     = 1;
  localparam int unsigned FlushBusy   = 0;
  localparam int unsigned FlushDone   = 1;
  localparam int unsigned FirstValid  = 31;
  localparam int unsigned UqidLsb     = 16;

  // ===========================================================================
  // Access decode
  // ===========================================================================

  logic                access;
  logic                write;
  logic                mapped;
  logic [ApbAddrW-1:0] reg_addr;

  // address bits 1:0 are ignored
  assign reg_addr = {apb_paddr_i[ApbAddrW-1:2], 2'b00};

  always_comb begin
    unique case (reg_addr)
      RegId, RegVersion, RegStatus, RegOccTrk, RegOccSnpVb, RegFlushBaseLo, RegFlushBaseHi,
      RegFlushLimLo, RegFlushLimHi, RegFlushCtrl, RegFlushStatus, RegErrStatus, RegErrFirst,
      RegErrFirstId, RegErrCount, RegIrqEnable, RegIrqStatus, RegPortCtrl: mapped = 1'b1;
      default:                                                             mapped = 1'b0;
    endcase
  end

  assign access = apb_psel_i && apb_penable_i;
  assign write  = access && apb_pwrite_i && mapped;

  logic write_base_lo;
  logic write_base_hi;
  logic write_limit_lo;
  logic write_limit_hi;
  logic write_flush_ctrl;
  logic write_flush_status;
  logic write_err_status;
  logic write_err_count;
  logic write_irq_enable;
  logic write_irq_status;
  logic write_port_ctrl;

  assign write_base_lo      = write && (reg_addr == RegFlushBaseLo);
  assign write_base_hi      = write && (reg_addr == RegFlushBaseHi);
  assign write_limit_lo     = write && (reg_addr == RegFlushLimLo);
  assign write_limit_hi     = write && (reg_addr == RegFlushLimHi);
  assign write_flush_ctrl   = write && (reg_addr == RegFlushCtrl);
  assign write_flush_status = write && (reg_addr == RegFlushStatus);
  assign write_err_status   = write && (reg_addr == RegErrStatus);
  assign write_err_count    = write && (reg_addr == RegErrCount);
  assign write_irq_enable   = write && (reg_addr == RegIrqEnable);
  assign write_irq_status   = write && (reg_addr == RegIrqStatus);
  assign write_port_ctrl    = write && (reg_addr == RegPortCtrl);

  // ===========================================================================
  // Flush range and control
  // ===========================================================================

  logic [AddrLoW-1:0] base_lo_q;
  logic [AddrHiW-1:0] base_hi_q;
  logic [AddrLoW-1:0] limit_lo_q;
  logic [AddrHiW-1:0] limit_hi_q;
  logic               flush_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_lo_q  <= '0;
      base_hi_q  <= '0;
      limit_lo_q <= '0;
      limit_hi_q <= '0;
    end else begin
      if (write_base_lo) begin
        base_lo_q <= apb_pwdata_i[31:LineOffW];
      end
      if (write_base_hi) begin
        base_hi_q <= apb_pwdata_i[AddrHiW-1:0];
      end
      if (write_limit_lo) begin
        limit_lo_q <= apb_pwdata_i[31:LineOffW];
      end
      if (write_limit_hi) begin
        limit_hi_q <= apb_pwdata_i[AddrHiW-1:0];
      end
    end
  end

  assign flush_start_o = write_flush_ctrl && apb_pwdata_i[CtrlStart] && !flush_busy_i;
  assign flush_all_o   = apb_pwdata_i[CtrlAll];
  assign flush_base_o  = {base_hi_q, base_lo_q};
  assign flush_limit_o = {limit_hi_q, limit_lo_q};

  // a new flush clears the done bit of the last one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_done_q <= 1'b0;
    end else if (flush_done_i) begin
      flush_done_q <= 1'b1;
    end else if (flush_start_o || (write_flush_status && apb_pwdata_i[FlushDone])) begin
      flush_done_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Error log controls
  // ===========================================================================

  assign err_status_clear_o = write_err_status ? apb_pwdata_i[NumErrClasses-1:0] : '0;
  assign err_count_clear_o  = write_err_count;

  // ===========================================================================
  // Interrupt
  // ===========================================================================

  logic [NumIrq-1:0] irq_enable_q;
  logic [NumIrq-1:0] irq_status_q;
  logic [NumIrq-1:0] irq_set;
  logic [NumIrq-1:0] irq_clear;
  logic              irq_q;

  assign irq_set[IrqErr]   = err_event_i;
  assign irq_set[IrqFlush] = flush_done_i;
  assign irq_clear         = write_irq_status ? apb_pwdata_i[NumIrq-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      if (write_irq_enable) begin
        irq_enable_q <= apb_pwdata_i[NumIrq-1:0];
      end
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q        <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // ===========================================================================
  // Port control
  // ===========================================================================

  logic [NumPorts-1:0] own_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_read_q <= '0;
    end else if (write_port_ctrl) begin
      own_read_q <= apb_pwdata_i[NumPorts-1:0];
    end
  end

  assign own_read_o = own_read_q;

  // ===========================================================================
  // Read data and response
  // ===========================================================================

  logic [OccTrkW-1:0] occ_trk;
  logic [31:0]        rdata;
  logic               init_done_q;

  // Registered like the AXI ready and H2D credit gates, so STATUS.init_done
  // reads 1 from the cycle in which they open.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done_i;
    end
  end

  always_comb begin
    occ_trk = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      occ_trk = occ_trk + OccTrkW'(trk_live_i[b]);
    end
  end

  always_comb begin
    rdata = '0;
    unique case (reg_addr)
      RegId:          rdata = IdValue;
      RegVersion:     rdata = VersionValue;
      RegStatus: begin
        rdata[StatusInit]  = init_done_q;
        rdata[StatusFlush] = flush_busy_i;
        rdata[StatusErr]   = (err_status_i != '0);
      end
      RegOccTrk:      rdata[OccTrkW-1:0] = occ_trk;
      RegOccSnpVb: begin
        rdata[SnpSlotW:0]           = snp_live_i;
        rdata[VbLiveLsb+:VicIdxW+1] = vb_live_i;
      end
      RegFlushBaseLo: rdata[31:LineOffW] = base_lo_q;
      RegFlushBaseHi: rdata[AddrHiW-1:0] = base_hi_q;
      RegFlushLimLo:  rdata[31:LineOffW] = limit_lo_q;
      RegFlushLimHi:  rdata[AddrHiW-1:0] = limit_hi_q;
      RegFlushStatus: begin
        rdata[FlushBusy] = flush_busy_i;
        rdata[FlushDone] = flush_done_q;
      end
      RegErrStatus:   rdata[NumErrClasses-1:0] = err_status_i;
      RegErrFirst: begin
        rdata[FirstValid]    = err_first_valid_i;
        rdata[ErrClassW-1:0] = err_first_cls_i;
      end
      RegErrFirstId: begin
        rdata[CqidW-1:0]      = err_first_cqid_i;
        rdata[UqidLsb+:UqidW] = err_first_uqid_i;
      end
      RegErrCount:    rdata = err_count_i;
      RegIrqEnable:   rdata[NumIrq-1:0] = irq_enable_q;
      RegIrqStatus:   rdata[NumIrq-1:0] = irq_status_q;
      RegPortCtrl:    rdata[NumPorts-1:0] = own_read_q;
      default:        rdata = '0;
    endcase
  end

  // While the block is in reset an access phase waits, and its write strobes
  // reach only logic held in reset. Out of reset a transfer completes in its
  // access phase with the data of that cycle.
  assign apb_pready_o  = rst_ni;
  assign apb_prdata_o  = (access && !apb_pwrite_i) ? rdata : '0;
  assign apb_pslverr_o = access && rst_ni && !mapped;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // checked in reset too
  `HWD_ASSERT(a_apb_wait_in_reset, !rst_ni |-> !apb_pready_o && !apb_pslverr_o, clk_i, 1'b1)

  `HWD_ASSERT(a_apb_setup_first,
              access |-> $past(apb_psel_i) && (!$past(apb_penable_i) || !$past(apb_pready_o)),
              clk_i, rst_ni)
  `HWD_ASSERT(a_apb_addr_held, access |-> $stable(apb_paddr_i), clk_i, rst_ni)
  `HWD_ASSERT(a_apb_write_held, access |-> $stable(apb_pwrite_i), clk_i, rst_ni)
  `HWD_ASSERT_KNOWN(a_apb_psel_known, apb_psel_i, clk_i, rst_ni)
  `HWD_ASSERT(a_occ_trk_range, occ_trk <= OccTrkW'(NumTrk), clk_i, rst_ni)

endmodule
