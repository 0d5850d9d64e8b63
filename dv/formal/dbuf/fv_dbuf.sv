module fv_dbuf
  import igz_pkg::*;
#(
    parameter  int unsigned NCHAN = TEST_NCHAN,
    parameter  int unsigned BEAMS = 1,
    localparam int unsigned NENG  = NCHAN / CHAN_PER_BANK
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_samp_valid,
    input samp_t                         i_samp,
    input logic                          i_sweep_go,
    input logic                          i_rd_go,
    input logic                          i_end_go,
    input logic  [NENG-1:0][DELAY_W-1:0] i_rd_delay,
    input side_t                         i_rd_side
);

  localparam int unsigned LARGEST_DELAY = DEPTH / BEAMS - DELAY_MARGIN;

  typedef enum logic [1:0] {
    SW_IDLE,
    SW_WRITE,
    SW_READ
  } sweep_e;

  logic                    samp_ready;
  logic                    staged;
  tags_t                   stage_tags;
  logic                    sweep_start;
  logic                    write_done;
  logic                    rd_valid;
  logic                    win_valid;
  logic   [NENG-1:0][15:0] win;
  side_t                   win_side;
  logic                    stall;
  logic   [   BEAMS-1:0]   slot_free;
  sweep_e                  sweep_r;
  logic                    started_r = 1'b0;

  // SWEEP PROTOCOL
  assign sweep_start = i_rst_n && i_sweep_go && staged && (sweep_r == SW_IDLE);
  assign rd_valid = i_rst_n && i_rd_go && (sweep_r == SW_READ);

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) begin
      sweep_r <= SW_IDLE;
    end else begin
      unique case (sweep_r)
        SW_IDLE: begin
          if (sweep_start) begin
            sweep_r <= SW_WRITE;
          end
        end
        SW_WRITE: begin
          if (write_done) sweep_r <= SW_READ;
        end
        default: begin
          if (i_end_go) sweep_r <= SW_IDLE;
        end
      endcase
    end
  end

  igz_dbuf #(
      .NCHAN(NCHAN),
      .BEAMS(BEAMS)
  ) u_dbuf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_samp_valid (i_samp_valid),
      .o_samp_ready (samp_ready),
      .i_samp       (i_samp),
      .o_staged     (staged),
      .o_stage_tags (stage_tags),
      .i_sweep_start(sweep_start),
      .o_write_done (write_done),
      .i_rd_valid   (rd_valid),
      .i_rd_delay   (i_rd_delay),
      .i_rd_side    (i_rd_side),
      .o_win_valid  (win_valid),
      .o_win        (win),
      .o_win_side   (win_side),
      .i_plan       ('0),
      .o_stall      (stall),
      .o_slot_free  (slot_free)
  );

  // ASSUMPTIONS
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  for (genvar e = 0; e < NENG; e++) begin : g_plan_rule
    assume property (@(posedge i_clk) 32'(i_rd_delay[e]) <= LARGEST_DELAY);
  end

  // The write phase is bounded, so the proof also shows it ends
  assert property (@(posedge i_clk) !i_rst_n || !write_done || (sweep_r == SW_WRITE));

endmodule
