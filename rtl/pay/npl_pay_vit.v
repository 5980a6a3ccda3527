module npl_pay_vit (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clear,
    input  wire        blk_start,
    input  wire [10:0] blk_base,
    input  wire [10:0] blk_steps,
    input  wire        soft_vld,
    input  wire [ 3:0] soft_value,
    output wire        out_vld,
    output wire        out_bit,
    output wire [10:0] out_index,
    output wire        done,
    output wire        busy
);

  `include "npl_defs.vh"
  `include "npl_regs.vh"
  `include "npl_pay_regs.vh"

  localparam STATES = 64;
  localparam PM_W = 10;
  localparam BM_W = 5;
  localparam STEP_W = 11;
  localparam RAM_DEPTH = 2048;
  localparam [PM_W-1:0] PM_START_PENALTY = 10'd192;
  localparam [3:0] SOFT_MIN = 4'b1000;
  localparam [3:0] SOFT_CLIP = 4'b1001;
  localparam [4:0] COST_MID = 5'd7;

  // a branch's coded pair for the register {input, previous six inputs}
  function [1:0] branch_code;
    input [6:0] value;
    begin
      branch_code = {^(value & NPL_CONV_G0), ^(value & NPL_CONV_G1)};
    end
  endfunction

  reg  [STATES*PM_W-1:0] pm_q;
  reg                    acs_active_q;
  reg                    first_half_q;
  reg  [            3:0] soft_first_q;
  reg  [     STEP_W-1:0] acs_step_q;
  reg  [     STEP_W-1:0] acs_base_q;

  reg                    tb_active_q;
  reg                    tb_rvld_q;
  reg  [     STEP_W-1:0] tb_step_q;
  reg  [     STEP_W-1:0] tb_rd_step_q;
  reg  [     STEP_W-1:0] tb_base_q;
  reg  [            5:0] tb_state_q;
  reg                    tb_out_vld_q;
  reg                    tb_out_bit_q;
  reg  [     STEP_W-1:0] tb_out_index_q;
  reg                    done_q;

  wire [            3:0] soft_a;
  wire [            3:0] soft_b;
  wire [       BM_W-1:0] cost_a0;
  wire [       BM_W-1:0] cost_a1;
  wire [       BM_W-1:0] cost_b0;
  wire [       BM_W-1:0] cost_b1;
  wire [       BM_W-1:0] bm             [0:3];
  wire                   acs_go;
  wire                   acs_end;
  wire [STATES*PM_W-1:0] pm_next;
  wire [     STATES-1:0] decision;
  wire                   tb_issue;
  wire                   tb_last_issue;
  wire [           63:0] ram_rdata;
  wire                   ram_en;
  wire [     STEP_W-1:0] ram_addr;
  wire [            5:0] tb_state_next;

  // branch metrics: distance of each soft_value value from the coded bit, 0 to 14
  assign soft_a  = (soft_first_q == SOFT_MIN) ? SOFT_CLIP : soft_first_q;
  assign soft_b  = (soft_value == SOFT_MIN) ? SOFT_CLIP : soft_value;
  assign cost_a0 = COST_MID - {{1{soft_a[3]}}, soft_a};
  assign cost_a1 = COST_MID + {{1{soft_a[3]}}, soft_a};
  assign cost_b0 = COST_MID - {{1{soft_b[3]}}, soft_b};
  assign cost_b1 = COST_MID + {{1{soft_b[3]}}, soft_b};
  assign bm[0]   = cost_a0 + cost_b0;
  assign bm[1]   = cost_a0 + cost_b1;
  assign bm[2]   = cost_a1 + cost_b0;
  assign bm[3]   = cost_a1 + cost_b1;

  assign acs_go  = acs_active_q && soft_vld && !first_half_q;
  assign acs_end = acs_go && (acs_step_q + 1'b1 == blk_steps);

  // add-compare-select; metrics wrap, so the compare takes the sign of the difference
  genvar n;
  generate
    for (n = 0; n < STATES; n = n + 1) begin : g_acs
      localparam integer PRED0 = (n % 32) * 2;
      localparam integer PRED1 = PRED0 + 1;
      localparam integer REG0_VALUE = (n / 32) * 64 + PRED0;
      localparam integer REG1_VALUE = (n / 32) * 64 + PRED1;
      localparam [6:0] REG0 = REG0_VALUE[6:0];
      localparam [6:0] REG1 = REG1_VALUE[6:0];
      localparam [1:0] CODE0 = branch_code(REG0);
      localparam [1:0] CODE1 = branch_code(REG1);
      wire [PM_W-1:0] metric0 = pm_q[PRED0*PM_W+:PM_W] + {{(PM_W - BM_W) {1'b0}}, bm[CODE0]};
      wire [PM_W-1:0] metric1 = pm_q[PRED1*PM_W+:PM_W] + {{(PM_W - BM_W) {1'b0}}, bm[CODE1]};
      wire [PM_W-1:0] diff = metric1 - metric0;
      assign decision[n] = diff[PM_W-1];
      assign pm_next[n*PM_W+:PM_W] = diff[PM_W-1] ? metric1 : metric0;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_q <= {(STATES * PM_W) {1'b0}};
      acs_active_q <= 1'b0;
      first_half_q <= 1'b1;
      soft_first_q <= 4'd0;
      acs_step_q <= {STEP_W{1'b0}};
      acs_base_q <= {STEP_W{1'b0}};
    end else if (clear) begin
      acs_active_q <= 1'b0;
      first_half_q <= 1'b1;
      acs_step_q   <= {STEP_W{1'b0}};
    end else if (blk_start) begin
      pm_q <= {{(STATES - 1) {PM_START_PENALTY}}, {PM_W{1'b0}}};
      acs_active_q <= 1'b1;
      first_half_q <= 1'b1;
      acs_step_q <= {STEP_W{1'b0}};
      acs_base_q <= blk_base;
    end else if (acs_active_q && soft_vld) begin
      first_half_q <= !first_half_q;
      if (first_half_q) soft_first_q <= soft_value;
      if (acs_go) begin
        pm_q <= pm_next;
        acs_step_q <= acs_step_q + 1'b1;
        if (acs_end) acs_active_q <= 1'b0;
      end
    end
  end

  // decision memory, writes take the port ahead of traceback reads
  assign tb_issue = tb_active_q && !acs_go;
  assign tb_last_issue = tb_issue && (tb_rd_step_q == {STEP_W{1'b0}});
  assign ram_en = acs_go || tb_issue;
  assign ram_addr = acs_go ? (acs_base_q + acs_step_q) : (tb_base_q + tb_rd_step_q);

  npl_ram_sp #(
      .DEPTH (RAM_DEPTH),
      .WIDTH (STATES),
      .MASK_W(1),
      .REQ_W (2)
  ) u_decisions (
      .clk  (clk),
      .req  ({tb_issue, acs_go}),
      .en   (ram_en),
      .we   (acs_go),
      .addr (ram_addr),
      .wdata(decision),
      .wmask(1'b1),
      .rdata(ram_rdata)
  );

  // traceback from state zero of the terminated block, newest step first
  assign tb_state_next = {tb_state_q[4:0], ram_rdata[tb_state_q]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_active_q <= 1'b0;
      tb_rvld_q <= 1'b0;
      tb_step_q <= {STEP_W{1'b0}};
      tb_rd_step_q <= {STEP_W{1'b0}};
      tb_base_q <= {STEP_W{1'b0}};
      tb_state_q <= 6'd0;
      tb_out_vld_q <= 1'b0;
      tb_out_bit_q <= 1'b0;
      tb_out_index_q <= {STEP_W{1'b0}};
      done_q <= 1'b0;
    end else if (clear) begin
      tb_active_q <= 1'b0;
      tb_rvld_q <= 1'b0;
      tb_state_q <= 6'd0;
      tb_out_vld_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      tb_rvld_q <= tb_issue;
      tb_out_vld_q <= tb_rvld_q;
      done_q <= tb_rvld_q && !tb_active_q && (tb_step_q == {STEP_W{1'b0}});
      if (acs_end) begin
        tb_active_q <= 1'b1;
        tb_base_q <= acs_base_q;
        tb_rd_step_q <= acs_step_q;
        tb_step_q <= acs_step_q;
        tb_state_q <= 6'd0;
      end else if (tb_issue) begin
        tb_rd_step_q <= tb_rd_step_q - 1'b1;
        if (tb_last_issue) tb_active_q <= 1'b0;
      end
      if (tb_rvld_q) begin
        tb_out_bit_q <= tb_state_q[5];
        tb_out_index_q <= tb_step_q;
        tb_state_q <= tb_state_next;
        tb_step_q <= tb_step_q - 1'b1;
      end
    end
  end

  assign out_vld = tb_out_vld_q;
  assign out_bit = tb_out_bit_q;
  assign out_index = tb_out_index_q;
  assign done = done_q;
  assign busy = acs_active_q || tb_active_q || tb_rvld_q || tb_out_vld_q;

endmodule
