// =============================================================================
// hwd_victim_offer.sv : free victim entry offers to the banks
// =============================================================================

module hwd_victim_offer
  import hwd_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic     [NumVictims-1:0]    valid_i,
  input  logic     [NumBanks-1:0]      want_i,
  input  logic     [NumBanks-1:0]      alloc_valid_i,
  output logic     [NumBanks-1:0]      free_valid_o,
  output vic_idx_t [NumBanks-1:0]      free_idx_o
);

  `include "hwd_assert.svh"

  // cycles a want flag lasts after the bank's last want pulse
  localparam int unsigned WantHold = 64;
  localparam int unsigned WantAgeW = $clog2(WantHold);
  localparam int unsigned RankW    = BankW + 1;

  typedef logic [NumVictims-1:0] vic_vec_t;

  function automatic vic_idx_t first_set(vic_vec_t vec);
    vic_idx_t idx;
    idx = '0;
    for (int i = NumVictims - 1; i >= 0; i--) begin
      if (vec[i]) begin
        idx = vic_idx_t'(i);
      end
    end
    return idx;
  endfunction

  // ===========================================================================
  // Offers
  // ===========================================================================

  // Each bank keeps its offered entry until it allocates it, so an entry
  // offered to a bank that wants one stays held for that bank. New entries
  // go first to wanting banks without an offer, in round-robin order, then to
  // the other banks in an order that rotates every cycle. When no entry is
  // left, a wanting bank takes the offer of a bank that does not want one.
  // Only the allocation pulses are late in the cycle, and they only steer
  // the ranks and the final selects.
  logic     [NumBanks-1:0]               want_q;
  logic     [NumBanks-1:0]               want_d;
  logic     [NumBanks-1:0][WantAgeW-1:0] want_age_q;
  logic     [NumBanks-1:0]               offer_valid_q;
  vic_idx_t [NumBanks-1:0]               offer_idx_q;
  logic     [NumBanks-1:0]               offer_valid_d;
  vic_idx_t [NumBanks-1:0]               offer_idx_d;
  logic     [BankW-1:0]                  rotate_q;
  logic     [BankW-1:0]                  want_ptr_q;
  logic     [BankW-1:0]                  want_ptr_d;

  vic_vec_t                              offered;
  vic_vec_t                              pool;
  logic     [NumBanks-1:0]               cand_valid;
  vic_idx_t [NumBanks-1:0]               cand_idx;
  logic     [NumBanks-1:0]               lacking;
  logic     [NumBanks-1:0]               need;
  logic     [NumBanks-1:0][RankW-1:0]    rank;
  logic     [RankW-1:0]                  lacking_count;
  logic     [RankW-1:0]                  cand_count;
  logic                                  steal_valid;
  logic     [BankW-1:0]                  steal_src;
  logic     [BankW-1:0]                  steal_dst;
  logic                                  steal_done;

  // want flags
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      want_d[b] = want_i[b] ||
                  (want_q[b] && !alloc_valid_i[b] &&
                   (want_age_q[b] != WantAgeW'(WantHold - 1)));
    end
  end

  // entries free and offered to nobody, from registers only
  always_comb begin
    vic_vec_t left;
    offered = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (offer_valid_q[b]) begin
        offered[offer_idx_q[b]] = 1'b1;
      end
    end
    pool       = ~valid_i & ~offered;
    left       = pool;
    cand_count = '0;
    for (int k = 0; k < NumBanks; k++) begin
      cand_valid[k] = |left;
      cand_idx[k]   = first_set(left);
      if (cand_valid[k]) begin
        left[cand_idx[k]] = 1'b0;
        cand_count        = cand_count + 1'b1;
      end
    end
  end

  // Candidate rank of each bank that needs an entry. Wanting banks rank
  // first, and a bank needs one when it has no offer or allocates now.
  always_comb begin
    lacking_count = '0;
    for (int b = 0; b < NumBanks; b++) begin
      lacking[b]    = want_q[b] && !offer_valid_q[b];
      need[b]       = !offer_valid_q[b] || alloc_valid_i[b];
      lacking_count = lacking_count + RankW'(lacking[b]);
    end
    for (int b = 0; b < NumBanks; b++) begin
      rank[b] = lacking[b] ? '0 : lacking_count;
      for (int k = 1; k < NumBanks; k++) begin
        if (lacking[b] && lacking[bank_t'(b - k)] &&
            (bank_t'(k) <= bank_t'(b) - want_ptr_q)) begin
          rank[b] = rank[b] + 1'b1;
        end
        if (!lacking[b] && need[bank_t'(b - k)] && !lacking[bank_t'(b - k)] &&
            (bank_t'(k) <= bank_t'(b) - rotate_q)) begin
          rank[b] = rank[b] + 1'b1;
        end
      end
    end
  end

  // one wanting bank left without an entry may take another bank's offer
  always_comb begin
    steal_valid = 1'b0;
    steal_dst   = '0;
    steal_src   = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (lacking[b] && (rank[b] == cand_count)) begin
        steal_dst = BankW'(b);
      end
    end
    for (int k = NumBanks - 1; k >= 0; k--) begin
      logic [BankW-1:0] bank;
      bank = rotate_q + BankW'(k);
      if (offer_valid_q[bank] && !want_q[bank]) begin
        steal_src = bank;
      end
    end
    steal_valid = (lacking_count > cand_count) && (|(offer_valid_q & ~want_q));
    steal_done  = steal_valid && !alloc_valid_i[steal_src];
  end

  // next offers
  always_comb begin
    want_ptr_d = want_ptr_q;
    for (int b = 0; b < NumBanks; b++) begin
      logic [RankW-1:0] r;
      r                = rank[b];
      offer_valid_d[b] = offer_valid_q[b];
      offer_idx_d[b]   = offer_idx_q[b];
      if (steal_done && (steal_src == BankW'(b))) begin
        offer_valid_d[b] = 1'b0;
      end else if (steal_done && (steal_dst == BankW'(b))) begin
        offer_valid_d[b] = 1'b1;
        offer_idx_d[b]   = offer_idx_q[steal_src];
      end else if (need[b]) begin
        offer_valid_d[b] = (r < RankW'(NumBanks)) && cand_valid[r[BankW-1:0]];
        offer_idx_d[b]   = cand_idx[r[BankW-1:0]];
      end
    end
    for (int k = 0; k < NumBanks; k++) begin
      logic [BankW-1:0] bank;
      bank = want_ptr_q + BankW'(k);
      if (lacking[bank] && offer_valid_d[bank]) begin
        want_ptr_d = bank + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      want_q        <= '0;
      want_age_q    <= '0;
      offer_valid_q <= '0;
      offer_idx_q   <= '0;
      rotate_q      <= '0;
      want_ptr_q    <= '0;
    end else begin
      want_q        <= want_d;
      offer_valid_q <= offer_valid_d;
      offer_idx_q   <= offer_idx_d;
      rotate_q      <= rotate_q + 1'b1;
      want_ptr_q    <= want_ptr_d;
      for (int b = 0; b < NumBanks; b++) begin
        if (want_i[b] || !want_q[b]) begin
          want_age_q[b] <= '0;
        end else begin
          want_age_q[b] <= want_age_q[b] + 1'b1;
        end
      end
    end
  end

  assign free_valid_o = offer_valid_q;
  assign free_idx_o   = offer_idx_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_chk
    `HWD_ASSERT(a_offer_free, free_valid_o[b] |-> !valid_i[free_idx_o[b]], clk_i, rst_ni)
    for (genvar c = b + 1; c < NumBanks; c++) begin : g_pair
      `HWD_ASSERT(a_offers_distinct,
                  free_valid_o[b] && free_valid_o[c] |-> free_idx_o[b] != free_idx_o[c],
                  clk_i, rst_ni)
    end

    // A bank may hold an unused entry for the whole 64 cycles of its want,
    // because the entry can be offered in the cycle after the want pulse.
    // The check therefore applies only while the want is still set.
`ifndef SYNTHESIS
    logic [WantAgeW:0] hold_age_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_age_q <= '0;
      end else if (want_q[b] && offer_valid_q[b] && !alloc_valid_i[b]) begin
        if (hold_age_q != (WantAgeW + 1)'(WantHold)) begin
          hold_age_q <= hold_age_q + 1'b1;
        end
      end else begin
        hold_age_q <= '0;
      end
    end

    `HWD_ASSERT(a_held_entry_used,
                want_q[b] && offer_valid_q[b] |-> hold_age_q < (WantAgeW + 1)'(WantHold),
                clk_i, rst_ni)
`endif
  end

  `HWD_ASSERT_KNOWN(a_want_known, want_i, clk_i, rst_ni)
  `HWD_ASSERT(a_want_not_alloc, (want_i & alloc_valid_i) == '0, clk_i, rst_ni)
  `HWD_ASSERT(a_steal_target, steal_valid |-> lacking[steal_dst] && !want_q[steal_src] &&
              offer_valid_q[steal_src], clk_i, rst_ni)

  `HWD_COVER(c_steal, steal_done, clk_i, rst_ni)
  `HWD_COVER(c_all_want, &want_q, clk_i, rst_ni)

endmodule
