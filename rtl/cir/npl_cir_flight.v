module npl_cir_flight #(
    parameter RADDR_W = 7,
    parameter TB_W = 4
) (
    clk,
    rst_n,
    srst,
    phase_search,
    phase_accum,
    run_search,
    run_accum,
    sts_running,
    fp_busy,
    grp_act,
    grp_mode,
    grp_copy,
    rd_copy,
    rd_copy_n,
    act_s1,
    search_s1,
    bank_s1,
    copy_s1,
    act_s2,
    search_s2,
    bank_s2,
    copy_s2,
    act_s3,
    search_s3,
    bank_s3,
    copy_s3,
    commit_s3,
    tail_s3,
    half_s3,
    row_s3,
    tb_s3,
    tap_s3,
    lane_acc_sat,
    lane_d_sat,
    grp_act_s4,
    grp_bank_s4,
    act_s6,
    search_s6,
    bank_s6,
    copy_s6,
    commit_s6,
    tail_s6,
    half_s6,
    row_s6,
    tb_s6,
    tap_s6,
    acc_busy,
    cir_busy,
    acc_sat_count,
    d_sat_count
);

  `include "npl_defs.vh"
  `include "npl_cir_regs.vh"

  localparam LANES = NPL_LANES;

  localparam [1:0] MODE_SEARCH = 2'd1;
  localparam [1:0] MODE_STS = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire phase_search;
  input wire phase_accum;
  input wire run_search;
  input wire run_accum;
  input wire sts_running;
  input wire fp_busy;
  input wire [1:0] grp_act;
  input wire [3:0] grp_mode;
  input wire [1:0] grp_copy;
  input wire [1:0] rd_copy;
  input wire [1:0] rd_copy_n;
  input wire [1:0] act_s1;
  input wire [1:0] search_s1;
  input wire [1:0] bank_s1;
  input wire [1:0] copy_s1;
  input wire [1:0] act_s2;
  input wire [1:0] search_s2;
  input wire [1:0] bank_s2;
  input wire [1:0] copy_s2;
  input wire [1:0] act_s3;
  input wire [1:0] search_s3;
  input wire [1:0] bank_s3;
  input wire [1:0] copy_s3;
  input wire [1:0] commit_s3;
  input wire [1:0] tail_s3;
  input wire [1:0] half_s3;
  input wire [2*RADDR_W-1:0] row_s3;
  input wire [2*TB_W-1:0] tb_s3;
  input wire [NPL_TAP_W-1:0] tap_s3;
  input wire [LANES-1:0] lane_acc_sat;
  input wire [LANES-1:0] lane_d_sat;
  output reg [1:0] grp_act_s4;
  output reg [1:0] grp_bank_s4;
  output reg [1:0] act_s6;
  output reg [1:0] search_s6;
  output reg [1:0] bank_s6;
  output reg [1:0] copy_s6;
  output reg [1:0] commit_s6;
  output reg [1:0] tail_s6;
  output reg [1:0] half_s6;
  output reg [2*RADDR_W-1:0] row_s6;
  output reg [2*TB_W-1:0] tb_s6;
  output reg [NPL_TAP_W-1:0] tap_s6;
  output reg [1:0] acc_busy;
  output reg [1:0] cir_busy;
  output reg [NPL_CIR_ST_SAT_W-1:0] acc_sat_count;
  output reg [NPL_CIR_ST_SAT_W-1:0] d_sat_count;

  integer g;

  // stages 4 to 6: control follows the lanes
  reg [1:0] act_s4;
  reg [1:0] act_s5;
  reg [1:0] search_s4;
  reg [1:0] search_s5;
  reg [1:0] bank_s4;
  reg [1:0] bank_s5;
  reg [1:0] copy_s4;
  reg [1:0] copy_s5;
  reg [1:0] commit_s4;
  reg [1:0] commit_s5;
  reg [1:0] tail_s4;
  reg [1:0] tail_s5;
  reg [1:0] half_s4;
  reg [1:0] half_s5;
  reg [2*RADDR_W-1:0] row_s4;
  reg [2*RADDR_W-1:0] row_s5;
  reg [2*TB_W-1:0] tb_s4;
  reg [2*TB_W-1:0] tb_s5;
  reg [NPL_TAP_W-1:0] tap_s4;
  reg [NPL_TAP_W-1:0] tap_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_s4 <= 2'b00;
      act_s5 <= 2'b00;
      act_s6 <= 2'b00;
    end else if (srst) begin
      act_s4 <= 2'b00;
      act_s5 <= 2'b00;
      act_s6 <= 2'b00;
    end else begin
      act_s4 <= act_s3;
      act_s5 <= act_s4;
      act_s6 <= act_s5;
    end
  end

  always @(*) begin
    grp_act_s4  = act_s4 & ~search_s4;
    grp_bank_s4 = bank_s4;
  end

  always @(posedge clk) begin
    search_s4 <= search_s3;
    search_s5 <= search_s4;
    search_s6 <= search_s5;
    bank_s4   <= bank_s3;
    bank_s5   <= bank_s4;
    bank_s6   <= bank_s5;
    copy_s4   <= copy_s3;
    copy_s5   <= copy_s4;
    copy_s6   <= copy_s5;
    tail_s4   <= tail_s3;
    tail_s5   <= tail_s4;
    tail_s6   <= tail_s5;
    half_s4   <= half_s3;
    half_s5   <= half_s4;
    half_s6   <= half_s5;
    tap_s4    <= tap_s3;
    tap_s5    <= tap_s4;
    tap_s6    <= tap_s5;
    row_s4    <= row_s3;
    row_s5    <= row_s4;
    row_s6    <= row_s5;
    tb_s4     <= tb_s3;
    tb_s5     <= tb_s4;
    tb_s6     <= tb_s5;
  end

  // commit of the pass, known before its tail beats
  always @(posedge clk) begin
    commit_s4 <= commit_s3;
    commit_s5 <= commit_s4;
    commit_s6 <= commit_s5;
  end

  // busy and in-flight accounting: reads of a pass use the current copy, and its writes reach the current
  // copy only once the pass has committed, so writes of an abandoned pass do not hold the bank
  function [1:0] hits;
    input [1:0] act;
    input [1:0] bank;
    input [1:0] search;
    input [1:0] copy;
    input [1:0] current;
    input write;
    integer gi;
    begin
      hits = 2'b00;
      for (gi = 0; gi < 2; gi = gi + 1) begin
        if (act[gi] && (!write || copy[gi] != current[bank[gi]])) begin
          if (search[gi]) hits = 2'b11;
          else hits[bank[gi]] = 1'b1;
        end
      end
    end
  endfunction

  reg [1:0] grp_bank;
  reg [1:0] grp_search;
  always @(*) begin
    for (g = 0; g < 2; g = g + 1) begin
      grp_bank[g]   = grp_mode[2*g+:2] == MODE_STS;
      grp_search[g] = grp_mode[2*g+:2] == MODE_SEARCH;
    end
  end

  wire [1:0] next_access = hits(
      grp_act, grp_bank, grp_search, grp_copy, rd_copy_n, 1'b0
  ) | hits(
      act_s5, bank_s5, search_s5, copy_s5, rd_copy_n, 1'b1
  );
  wire [1:0] flight_bank = next_access | hits(
      act_s1, bank_s1, search_s1, copy_s1, rd_copy, 1'b0
  ) | hits(
      act_s2, bank_s2, search_s2, copy_s2, rd_copy, 1'b1
  ) | hits(
      act_s3, bank_s3, search_s3, copy_s3, rd_copy, 1'b1
  ) | hits(
      act_s4, bank_s4, search_s4, copy_s4, rd_copy, 1'b1
  ) | hits(
      act_s6, bank_s6, search_s6, copy_s6, rd_copy, 1'b1
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_busy <= 2'b00;
      cir_busy <= 2'b00;
    end else begin
      acc_busy <= next_access;
      // The STS run of the first-path unit reads the two banks in alternate cycles, so a run holds both.
      cir_busy[0] <= phase_search || phase_accum || flight_bank[0] || fp_busy;
      cir_busy[1] <= phase_search || sts_running || flight_bank[1] || fp_busy;
    end
  end

  // saturation counts
  wire acc_sat_hit = (grp_act_s4[0] && |lane_acc_sat[3:0]) || (grp_act_s4[1] && |lane_acc_sat[7:4]);
  wire d_sat_hit = (act_s6[0] && search_s6[0] && |lane_d_sat[3:0]) ||
                   (act_s6[1] && search_s6[1] && |lane_d_sat[7:4]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_sat_count <= {NPL_CIR_ST_SAT_W{1'b0}};
      d_sat_count   <= {NPL_CIR_ST_SAT_W{1'b0}};
    end else if (srst) begin
      acc_sat_count <= {NPL_CIR_ST_SAT_W{1'b0}};
      d_sat_count   <= {NPL_CIR_ST_SAT_W{1'b0}};
    end else begin
      if (run_accum) acc_sat_count <= {NPL_CIR_ST_SAT_W{1'b0}};
      else if (acc_sat_hit && !(&acc_sat_count)) acc_sat_count <= acc_sat_count + 1'b1;
      if (run_search) d_sat_count <= {NPL_CIR_ST_SAT_W{1'b0}};
      else if (d_sat_hit && !(&d_sat_count)) d_sat_count <= d_sat_count + 1'b1;
    end
  end

endmodule
