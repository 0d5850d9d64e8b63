// Flop banks that park the context of every beam but the swept one.
module igz_clus_park
  import igz_pkg::*;
#(
    parameter int unsigned BEAMS  = 1,
    parameter int unsigned CTL_W  = 1,  // context bits that are reset
    parameter int unsigned DATA_W = 1   // context bits held without reset
) (
    /* verilator lint_off UNUSEDSIGNAL */  // one beam: no banks
    input  logic               i_clk,
    input  logic               i_rst_n,
    // SWAP
    input  logic               i_swap_valid,
    input  beam_t              i_swap_beam,
    input  beam_t              i_swap_bank,   // bank that parks the incoming beam
    input  logic  [ CTL_W-1:0] i_save_ctl,    // live context of the outgoing beam
    input  logic  [DATA_W-1:0] i_save_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // LIVE CONTEXT
    output logic               o_swap,
    output beam_t              o_beam,        // beam that owns the live context
    output logic  [ CTL_W-1:0] o_load_ctl,    // parked context of the incoming beam
    output logic  [DATA_W-1:0] o_load_data
);

  // A swap loads the live context from the bank of the incoming beam and parks
  // the outgoing beam in that same bank, in one cycle. The owner keeps the map
  // of beams to banks. Banks only load and hold, so a parked beam costs flops
  // and a mux level on the live load path, never a copy of the owner's logic.
  if (BEAMS > 1) begin : g_banks
    localparam int unsigned BANKS = BEAMS - 1;

    logic  [ CTL_W-1:0] bank_ctl_r [BANKS];
    logic  [DATA_W-1:0] bank_data_r[BANKS];
    beam_t              beam_r;

    assign o_swap = i_swap_valid;
    assign o_beam = beam_r;

    always_comb begin
      o_load_ctl  = bank_ctl_r[0];
      o_load_data = bank_data_r[0];
      for (int k = 1; k < BANKS; k++) begin
        if (i_swap_bank == beam_t'(k)) begin
          o_load_ctl  = bank_ctl_r[k];
          o_load_data = bank_data_r[k];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        beam_r <= '0;
        for (int k = 0; k < BANKS; k++) begin
          bank_ctl_r[k] <= '0;
        end
      end else if (i_swap_valid) begin
        beam_r <= i_swap_beam;
        for (int k = 0; k < BANKS; k++) begin
          if (i_swap_bank == beam_t'(k)) begin
            bank_ctl_r[k] <= i_save_ctl;
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_swap_valid) begin
        for (int k = 0; k < BANKS; k++) begin
          if (i_swap_bank == beam_t'(k)) begin
            bank_data_r[k] <= i_save_data;
          end
        end
      end
    end
  end else begin : g_single
    assign o_swap = 1'b0;
    assign o_beam = '0;
    assign o_load_ctl = '0;
    assign o_load_data = '0;
  end

endmodule
