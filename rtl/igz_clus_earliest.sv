// Earliest first time among the open clusters, ties to the older entry.
module igz_clus_earliest
  import igz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [CLUS_ENTRIES-1:0] i_valid,
    input time_t [CLUS_ENTRIES-1:0] i_first,
    input logic [CLUS_ENTRIES-1:0][CLUS_ENTRIES-1:0] i_older,  // [i][j]: i opened before j
    output logic o_valid,
    output time_t o_first,
    output logic [$clog2(CLUS_ENTRIES)-1:0] o_idx
);

  // ==========================================================================
  // TYPES
  // ==========================================================================
  localparam int unsigned ENTRIES = CLUS_ENTRIES;
  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned PARTS = 4;  // tree outputs after the first two levels

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [ENTRIES-1:0][ENTRIES-1:0] age_t;

  typedef struct packed {
    logic  valid;
    time_t first;
    idx_t  idx;
  } min_t;

  // Ties go to the older entry, which is also the early-close choice.
  function automatic min_t earliest(min_t a, min_t b, age_t older);
    if (!a.valid) begin
      earliest = b;
    end else if (!b.valid) begin
      earliest = a;
    end else if (a.first == b.first) begin
      earliest = older[a.idx][b.idx] ? a : b;
    end else begin
      earliest = time_before(b.first, a.first) ? b : a;
    end
  endfunction

  // ==========================================================================
  // TREE
  // ==========================================================================
  min_t min_leaf[ENTRIES];
  min_t min_level1[ENTRIES/2];
  min_t min_level2[PARTS];
  min_t min_level3[2];
  min_t min_part_r[PARTS];
  min_t min_r;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      min_leaf[i] = '{valid: i_valid[i], first: i_first[i], idx: idx_t'(i)};
    end
    for (int i = 0; i < ENTRIES / 2; i++) begin
      min_level1[i] = earliest(min_leaf[2*i], min_leaf[2*i+1], i_older);
    end
    for (int i = 0; i < PARTS; i++) begin
      min_level2[i] = earliest(min_level1[2*i], min_level1[2*i+1], i_older);
    end
    min_level3[0] = earliest(min_part_r[0], min_part_r[1], i_older);
    min_level3[1] = earliest(min_part_r[2], min_part_r[3], i_older);
  end

  // Two register stages, so the result lags the table by two cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < PARTS; i++) begin
        min_part_r[i].valid <= 1'b0;
      end
      min_r.valid <= 1'b0;
    end else begin
      min_part_r <= min_level2;
      min_r <= earliest(min_level3[0], min_level3[1], i_older);
    end
  end

  assign o_valid = min_r.valid;
  assign o_first = min_r.first;
  assign o_idx   = min_r.idx;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // Table state two cycles back, when the result was taken
  logic  [ENTRIES-1:0] valid_p1_r;
  logic  [ENTRIES-1:0] valid_p2_r;
  time_t [ENTRIES-1:0] first_p1_r;
  time_t [ENTRIES-1:0] first_p2_r;
  logic  [        1:0] run_r;  // cycles out of reset, up to two

  always_ff @(posedge i_clk) begin
    valid_p1_r <= i_valid;
    valid_p2_r <= valid_p1_r;
    first_p1_r <= i_first;
    first_p2_r <= first_p1_r;
    if (!i_rst_n) begin
      run_r <= '0;
    end else if (run_r != 2'd2) begin
      run_r <= run_r + 1'b1;
    end
  end

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));
  a_result_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
      {o_first, o_idx}
  ));
  a_points_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> valid_p2_r[o_idx] && (first_p2_r[o_idx] == o_first));
  a_valid_when_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (run_r == 2'd2) |-> (o_valid == (valid_p2_r != '0)));

  for (genvar j = 0; j < ENTRIES; j++) begin : g_entry_check
    a_not_after :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_valid && valid_p2_r[j] |-> !time_before(
        first_p2_r[j], o_first
    ));
  end
`endif

endmodule
