// Candidate record of one closed cluster.
module igz_clus_record
  import igz_pkg::*;
#(
    parameter  int unsigned TIERS = 1,
    localparam int unsigned POS_W = (TIERS > 1) ? TRIAL_POS_W : DM_W
) (
    /* verilator lint_off UNUSEDSIGNAL */  // the time goes out beside the record
    input  hit_t             i_best,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [     15:0] i_size,
    input  logic [POS_W-1:0] i_dm_lo,
    input  logic [POS_W-1:0] i_dm_hi,
    input  logic             i_truncated,
    output rec_t             o_rec
);

  // Positions leave clipped to 0..8191, the sign of the offset word giving r < 0
  function automatic logic [REC_DM_W-1:0] rec_pos(logic [POS_W-1:0] pos);
    logic [TRIAL_POS_W-1:0] wide;
    wide = TRIAL_POS_W'(pos);
    if (!wide[TRIAL_POS_W-1]) begin
      rec_pos = '0;
    end else if (wide[TRIAL_POS_W-2:REC_DM_W] != '0) begin
      rec_pos = '1;
    end else begin
      rec_pos = wide[REC_DM_W-1:0];
    end
  endfunction

  always_comb begin
    logic [REC_DM_W-1:0] rec_lo;
    logic [REC_DM_W-1:0] rec_hi;
    o_rec = '0;
    o_rec.count = i_best.count;
    o_rec.dm = i_best.dm;
    o_rec.width = i_best.width;
    o_rec.snr = i_best.snr;
    o_rec.size = i_size;
    if (TIERS > 1) begin
      rec_lo = rec_pos(i_dm_lo);
      rec_hi = rec_pos(i_dm_hi);
      o_rec.beam = i_best.tier;
      o_rec.dm_lo = rec_lo[DM_W-1:0];
      o_rec.dm_hi = rec_hi[DM_W-1:0];
      o_rec.dm_lo_top = rec_lo[REC_DM_W-1:DM_W];
      o_rec.dm_hi_top = rec_hi[REC_DM_W-1:DM_W];
    end else begin
      o_rec.dm_lo = dm_t'(i_dm_lo);
      o_rec.dm_hi = dm_t'(i_dm_hi);
    end
    o_rec.flags = '{
        epoch: i_best.epoch,
        fill: i_best.fill,
        overflow: 1'b0,
        truncated: i_truncated,
        storm: 1'b0
    };
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // The module has no clock, so the checks are deferred immediate ones
  if (TIERS > 1) begin : g_tier_check
    function automatic int clipped(logic [POS_W-1:0] pos);
      int value;
      value   = int'(pos) - int'(POS_ZERO);
      clipped = (value < 0) ? 0 : (value > 8191) ? 8191 : value;
    endfunction

    always_comb begin
      if (!$isunknown({i_dm_lo, i_dm_hi})) begin
        a_lo_clipped : assert final (int'({o_rec.dm_lo_top, o_rec.dm_lo}) == clipped(i_dm_lo));
        a_hi_clipped : assert final (int'({o_rec.dm_hi_top, o_rec.dm_hi}) == clipped(i_dm_hi));
      end
    end
  end else begin : g_one_tier_check
    always_comb begin
      a_no_top :
      assert final ((o_rec.dm_lo_top == '0) && (o_rec.dm_hi_top == '0) && (o_rec.beam == '0));
    end
  end

  always_comb begin
    if (!$isunknown({i_best, i_size, i_dm_lo, i_dm_hi, i_truncated})) begin
      a_rec_known : assert final (!$isunknown(o_rec));
    end
    a_flags : assert final (!o_rec.flags.overflow && !o_rec.flags.storm);
  end
`endif

endmodule
