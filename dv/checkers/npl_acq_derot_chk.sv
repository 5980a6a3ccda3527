module npl_acq_derot_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        srst,
    input logic        enable,
    input logic        rotate,
    input logic [10:0] period,
    input logic        wr_ok,
    input logic [ 6:0] wr_quad_a,
    input logic [ 6:0] wr_quad_b,
    input logic        in_vld,
    input logic [ 6:0] rd_quad_a,
    input logic [ 6:0] rd_quad_b,
    input logic [ 2:0] count
);

  localparam int QUADS = 127;
  localparam logic [6:0] LAST_QUAD = 7'(QUADS - 1);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || srst);

  // Cycle of the last write of every quad. A quad read in the fourth stored symbol or later
  // must hold the turn of the symbol before, written under one symbol earlier; a write still
  // in flight leaves the one of two symbols back.
  longint unsigned now;
  longint unsigned written[QUADS];
  longint unsigned span;
  logic fresh_a;
  logic fresh_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= 0;
      for (int q = 0; q < QUADS; q++) written[q] <= 0;
    end else begin
      now <= now + 1;
      if (wr_ok) begin
        written[wr_quad_a] <= now;
        written[wr_quad_b] <= now;
      end
    end
  end

  always_comb begin
    span = {56'd0, period[10:3]};
    fresh_a = (rd_quad_a <= LAST_QUAD) && (now - written[rd_quad_a] <= span);
    fresh_b = (rd_quad_b <= LAST_QUAD) && (now - written[rd_quad_b] <= span);
  end

  a_sector_fresh :
  assert property ((enable && rotate && in_vld && count == 3'd4) |-> (fresh_a && fresh_b))
  else $error("%m: sector of quad %0d or %0d read before the symbol before wrote it", rd_quad_a, rd_quad_b);

  a_sector_quads :
  assert property ((enable && rotate && wr_ok) |-> (wr_quad_a != wr_quad_b))
  else $error("%m: one quad written twice in a cycle");

  a_known :
  assert property (!$isunknown({in_vld, count}))
  else $error("%m: control state unknown");

endmodule

bind npl_acq_derot npl_acq_derot_chk u_derot_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .srst     (srst),
    .enable   (enable),
    .rotate   (rotate),
    .period   (period),
    .wr_ok    (wr_ok),
    .wr_quad_a(wr_quad_a),
    .wr_quad_b(wr_quad_b),
    .in_vld   (in_vld),
    .rd_quad_a(rd_quad_a),
    .rd_quad_b(rd_quad_b),
    .count    (count)
);
