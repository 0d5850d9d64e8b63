// Payload slot pool of the packet window: the slot offer and the open claim.
module igz_prx_slots #(
    parameter  int unsigned SLOTS  = 16,
    localparam int unsigned SLOT_W = $clog2(SLOTS)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    // PARSER
    output logic              o_free_valid,
    output logic [SLOT_W-1:0] o_free_slot,
    input  logic              i_claim,
    input  logic              i_done,
    output logic [SLOT_W-1:0] o_claim_slot,
    // FREES
    input  logic              i_drop,        // not taken at the decision
    input  logic [SLOT_W-1:0] i_drop_slot,
    input  logic              i_sent,        // last channel taken at the output
    input  logic [SLOT_W-1:0] i_sent_slot
);

  typedef logic [SLOT_W-1:0] slot_t;

  logic [SLOTS-1:0] busy_r;
  logic [SLOTS-1:0] busy_nxt;
  logic free_valid_r;
  slot_t free_slot_r;
  logic claim_open_r;
  slot_t claim_slot_r;

  // ==========================================================================
  // SLOT OFFER
  // ==========================================================================
  slot_t offer_slot;
  logic offer_valid;

  always_comb begin
    busy_nxt = busy_r;
    if (i_drop) begin
      busy_nxt[i_drop_slot] = 1'b0;
    end
    if (i_sent) begin
      busy_nxt[i_sent_slot] = 1'b0;
    end
    if (i_claim) begin
      busy_nxt[free_slot_r] = 1'b1;
    end
  end

  always_comb begin
    offer_valid = 1'b0;
    offer_slot  = '0;
    for (int unsigned slot = SLOTS; slot > 0; slot--) begin
      if (!busy_nxt[slot-1]) begin
        offer_valid = 1'b1;
        offer_slot  = slot_t'(slot - 1);
      end
    end
  end

  // ==========================================================================
  // REGISTERS
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      free_valid_r <= 1'b0;
      claim_open_r <= 1'b0;
    end else begin
      busy_r <= busy_nxt;
      free_valid_r <= offer_valid;
      if (i_claim) begin
        claim_open_r <= 1'b1;
      end else if (i_done) begin
        claim_open_r <= 1'b0;
      end
    end
  end

  // Slot numbers, qualified by the control state above
  always_ff @(posedge i_clk) begin
    free_slot_r <= offer_slot;
    if (i_claim) begin
      claim_slot_r <= free_slot_r;
    end
  end

  assign o_free_valid = free_valid_r;
  assign o_free_slot  = free_slot_r;
  assign o_claim_slot = claim_slot_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_offer_free_fv :
  assert property (@(posedge i_clk) !i_rst_n || !free_valid_r || !busy_r[free_slot_r]);

`ifndef FORMAL
  a_claim_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_claim |-> o_free_valid);
  a_one_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_claim |-> !claim_open_r || i_done);
  a_known_control :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_free_valid));
`endif
`endif

endmodule
