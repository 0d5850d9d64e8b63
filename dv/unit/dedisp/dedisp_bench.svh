int errors = 0;

function automatic void fail(string message);
  errors++;
  $error("%s: %s", BENCH, message);
endfunction

// ==========================================================================
// CLOCK, RESET, WATCHDOG
// ==========================================================================
logic clk = 1'b0;
logic rst_n = 1'b0;
logic full_rst_n = 1'b0;  // the full build is never reset in mid-run
longint unsigned cycle = 0;

always #5 clk = ~clk;

always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle > MAX_CYCLES) begin
    $fatal(1, "%s: watchdog, no end after %0d cycles", BENCH, MAX_CYCLES);
  end
end

// ==========================================================================
// TEST BUILD UNDER TEST
// ==========================================================================
logic                             samp_valid;
logic                             samp_ready;
samp_t                            samp;
logic                             staged;
tags_t                            stage_tags;
logic                             sweep_start;
logic                             write_done;
logic                             rd_valid;
logic     [NENG-1:0][DELAY_W-1:0] rd_delay;
side_t                            rd_side;
logic                             win_valid;
logic     [NENG-1:0][       15:0] win;
side_t                            win_side;
logic                             stall;
logic     [BEAMS-1:0]             slot_free;
tags_t                            sweep_tags;
logic                             snr_ready;
plan_t                            plan;
logic                             coef_rd_en;
chan_t                            coef_rd_addr;
coef_t                            coef_rd_data;
logic                             busy;
logic                             sweep_event;
logic                             dd_valid;
dd_beat_t                         dd;

igz_dbuf #(
    .NCHAN(NCHAN),
    .BEAMS(BEAMS),
    .TIERS(TIERS)
) u_dbuf (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_samp_valid (samp_valid),
    .o_samp_ready (samp_ready),
    .i_samp       (samp),
    .o_staged     (staged),
    .o_stage_tags (stage_tags),
    .i_sweep_start(sweep_start),
    .o_write_done (write_done),
    .i_rd_valid   (rd_valid),
    .i_rd_delay   (rd_delay),
    .i_rd_side    (rd_side),
    .o_win_valid  (win_valid),
    .o_win        (win),
    .o_win_side   (win_side),
    .i_plan       (plan),
    .o_stall      (stall),
    .o_slot_free  (slot_free)
);

igz_dly #(
    .NCHAN  (NCHAN),
    .NDM_MAX(NDM_MAX),
    .BEAMS  (BEAMS),
    .TIERS  (TIERS)
) u_dly (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_staged      (staged),
    .i_stage_tags  (stage_tags),
    .o_sweep_start (sweep_start),
    .i_write_done  (write_done),
    .o_rd_valid    (rd_valid),
    .o_rd_delay    (rd_delay),
    .o_rd_side     (rd_side),
    .o_sweep_tags  (sweep_tags),
    .i_snr_ready   (snr_ready),
    .i_plan        (plan),
    .o_coef_rd_en  (coef_rd_en),
    .o_coef_rd_addr(coef_rd_addr),
    .i_coef_rd_data(coef_rd_data),
    .o_busy        (busy),
    .o_sweep       (sweep_event)
);

igz_sum #(
    .NCHAN(NCHAN),
    .BEAMS(BEAMS),
    .TIERS(TIERS)
) u_sum (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_win_valid (win_valid),
    .i_win       (win),
    .i_win_side  (win_side),
    .i_sweep_tags(sweep_tags),
    .o_dd_valid  (dd_valid),
    .o_dd        (dd)
);

// ==========================================================================
// PLANS AND COEF PORT MODEL
// ==========================================================================
int unsigned plan_ndm [MAX_PLANS];
int unsigned plan_dm0 [MAX_PLANS];
int unsigned plan_coef[MAX_PLANS][NCHAN];
int          plan_max [MAX_PLANS];
int unsigned plan_tiers[MAX_PLANS];
int unsigned tier_ndm [MAX_PLANS][TIERS_LIMIT];  // tier 0 repeats plan_ndm and plan_dm0
int unsigned tier_dm0 [MAX_PLANS][TIERS_LIMIT];
int unsigned tier_region[MAX_PLANS][TIERS_LIMIT];
int          tier_max [MAX_PLANS][TIERS_LIMIT];
int          plan_count = 0;
int          shadow_plan = -1;  // plan shown on i_plan and the COEF port
coef_t       coef_p1;

always @(posedge clk) begin
  coef_p1      <= (coef_rd_en && shadow_plan >= 0) ? coef_t'(plan_coef[shadow_plan][coef_rd_addr]) : 'x;
  coef_rd_data <= coef_p1;
end

// Tier fields as the registers form them: regions and rows in tier order
always_comb begin
  int unsigned words;
  int unsigned rows;
  plan = '0;
  if (shadow_plan >= 0) begin
    plan.ndm       = NDM_W'(plan_ndm[shadow_plan]);
    plan.dm0       = DM0_W'(plan_dm0[shadow_plan]);
    plan.max_delay = DELAY_W'(plan_max[shadow_plan]);
    plan.tiers     = TIERS_W'(plan_tiers[shadow_plan]);
    words = 0;
    rows  = 0;
    for (int k = 0; k < int'(plan_tiers[shadow_plan]); k++) begin
      plan.tier[k].ndm       = NDM_W'(tier_ndm[shadow_plan][k]);
      plan.tier[k].dm0       = DM0_W'(tier_dm0[shadow_plan][k]);
      plan.tier[k].region    = TIER_REGION_W'(tier_region[shadow_plan][k]);
      plan.tier[k].max_delay = DELAY_W'(tier_max[shadow_plan][k]);
      plan.tier[k].row_base  = NDM_W'(rows);
      plan.tier[k].word_base = WORD_W'(words);
      words += tier_region[shadow_plan][k] / SAMP_PER_WORD;
      rows  += tier_ndm[shadow_plan][k];
    end
  end
end

function automatic int delay_of(int p, int c, int d);
  longint product;
  product = longint'(plan_coef[p][c]) * longint'(plan_dm0[p] + d);
  return int'((product + 32768) >> 16);
endfunction

// Delays grow with the DM, so the last trial holds the largest
function automatic int max_delay_of(int p);
  int worst = 0;
  for (int c = 0; c < NCHAN; c++) begin
    if (delay_of(p, c, int'(plan_ndm[p]) - 1) > worst) worst = delay_of(p, c, int'(plan_ndm[p]) - 1);
  end
  return worst;
endfunction

// Random COEF under a largest delay; with exact set, one channel hits it
function automatic int new_plan(int ndm, int dm0, int limit, bit exact);
  int p = plan_count;
  longint last = longint'(dm0 + ndm - 1);
  longint top;
  plan_count++;
  if (plan_count > MAX_PLANS) $fatal(1, "%s: too many plans", BENCH);
  if (ndm > int'(NDM_MAX / BEAMS)) $fatal(1, "%s: NDM %0d refused by the rule", BENCH, ndm);
  plan_ndm[p] = ndm;
  plan_dm0[p] = dm0;
  top = (last == 0) ? 0 : ((longint'(limit) << 16) - 32768) / last;
  if (top > 24'hFF_FFFF) top = 24'hFF_FFFF;
  for (int c = 0; c < NCHAN; c++) begin
    plan_coef[p][c] = (c == NCHAN - 1) ? 0 : int'($urandom_range(int'(top), 0));
  end
  if (exact && last != 0) begin
    plan_coef[p][$urandom_range(NCHAN-2, 0)] = int'(((longint'(limit) << 16) - 32768 + last - 1) / last);
  end
  plan_max[p] = max_delay_of(p);
  plan_tiers[p] = 1;
  tier_ndm[p][0] = plan_ndm[p];
  tier_dm0[p][0] = plan_dm0[p];
  tier_region[p][0] = DEPTH;
  tier_max[p][0] = plan_max[p];
  if (plan_max[p] + DELAY_MARGIN > REGION_DEPTH) $fatal(1, "%s: plan %0d refused by the rule", BENCH, p);
  if (exact && plan_max[p] != limit) $fatal(1, "%s: plan %0d misses delay %0d", BENCH, p, limit);
  return p;
endfunction

// ==========================================================================
// SAMPLE DRIVER
// ==========================================================================
task automatic drive_sample(byte value, int c, logic epoch, int b, count_t count, time_t t);
  samp_valid   <= 1'b1;
  samp.q       <= q_t'(value);
  samp.power   <= dpower_t'($urandom);
  samp.first   <= (c == 0);
  samp.last    <= (c == NCHAN - 1);
  samp.fill    <= 1'($urandom_range(7, 0) == 0);
  samp.restart <= 1'($urandom_range(31, 0) == 0);
  samp.epoch   <= epoch;
  samp.beam    <= beam_t'(b);
  samp.tier    <= '0;
  samp.count   <= count;
  samp.t       <= t;
endtask

// ==========================================================================
// SNR READY
// ==========================================================================
// A task, called from an always block that each bench places after its
// sample source: the simulator seeds a process by its place in the module.
int unsigned snr_ready_pct = 100;

task automatic drive_snr_ready();
  snr_ready <= ($urandom_range(99, 0) < snr_ready_pct);
endtask

// ==========================================================================
// SEQUENCE TASKS
// ==========================================================================
task automatic wait_cycles(int n);
  repeat (n) @(posedge clk);
endtask

task automatic wait_batches(int n);
  int target = fewest_batches() + n;
  while (fewest_batches() < target) @(posedge clk);
endtask

task automatic drain();
  int guard = 0;
  while ((!all_swept() || cur_batch >= 0 || busy) && guard < 400_000) begin
    @(posedge clk);
    guard++;
  end
  if (guard >= 400_000) $fatal(1, "%s: sweeps never drained", BENCH);
endtask

// Switch plans at the next batch boundary once the last switch has been swept
task automatic switch_plan(int p);
  while (src_plan >= 0 && seen_plan != src_plan) @(posedge clk);
  next_plan = p;
  while (next_plan >= 0) @(posedge clk);
endtask

// Both builds leave reset and the full build's source starts
task automatic leave_reset();
  wait_cycles(5);
  rst_n <= 1'b1;
  full_rst_n <= 1'b1;
  full_on = 1'b1;
endtask

task automatic do_reset(int n);
  rst_n <= 1'b0;
  wait_cycles(n);
  rst_n <= 1'b1;
endtask
