module npl_key_kdf (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         clear,
    input  wire         start,
    input  wire [  2:0] start_sess,
    input  wire [  7:0] start_ident,
    input  wire [ 31:0] start_epoch,
    input  wire         abort,
    output wire         req,
    output wire [127:0] req_din,
    input  wire         gnt,
    input  wire         rsp_vld,
    input  wire [127:0] rsp_data,
    output wire         busy,
    output wire [  2:0] sess,
    output wire         out_wr,
    output wire [  2:0] out_index,
    output wire [127:0] out_data,
    output wire         commit
);

  localparam [2:0] STEP_SUBKEY = 3'd0;
  localparam [2:0] STEP_LAST = 3'd5;
  localparam [55:0] LABEL = 56'h4E_50_4C_2D_4B_44_46;
  localparam [15:0] OUT_BITS = 16'd512;
  localparam [7:0] CMAC_RB = 8'h87;

  reg          busy_q;
  reg          wait_q;
  reg  [  2:0] step_q;
  reg  [  2:0] sess_q;
  reg  [  7:0] ident_q;
  reg  [ 31:0] epoch_q;
  reg  [127:0] subkey_q;
  reg          commit_q;

  wire [127:0] message;
  wire [127:0] doubled;

  // fixed input block: counter, label, separator, context, output length
  assign message = {5'd0, step_q, LABEL, 8'h00, ident_q, epoch_q, OUT_BITS};
  assign doubled = {rsp_data[126:0], 1'b0} ^ {120'd0, rsp_data[127] ? CMAC_RB : 8'h00};

  assign req = busy_q && !wait_q;
  assign req_din = (step_q == STEP_SUBKEY) ? 128'd0 : (message ^ subkey_q);
  assign busy = busy_q || commit_q;
  assign sess = sess_q;
  assign out_wr = rsp_vld && (step_q != STEP_SUBKEY);
  assign out_index = step_q;
  assign out_data = rsp_data;
  assign commit = commit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= 1'b0;
      wait_q   <= 1'b0;
      step_q   <= STEP_SUBKEY;
      sess_q   <= 3'd0;
      ident_q  <= 8'd0;
      epoch_q  <= 32'd0;
      subkey_q <= 128'd0;
      commit_q <= 1'b0;
    end else if (clear || abort) begin
      busy_q   <= 1'b0;
      wait_q   <= 1'b0;
      step_q   <= STEP_SUBKEY;
      subkey_q <= 128'd0;
      commit_q <= 1'b0;
    end else begin
      commit_q <= 1'b0;
      if (start) begin
        busy_q  <= 1'b1;
        wait_q  <= 1'b0;
        step_q  <= STEP_SUBKEY;
        sess_q  <= start_sess;
        ident_q <= start_ident;
        epoch_q <= start_epoch;
      end else if (gnt) begin
        wait_q <= 1'b1;
      end else if (rsp_vld) begin
        wait_q <= 1'b0;
        step_q <= step_q + 1'b1;
        if (step_q == STEP_SUBKEY) subkey_q <= doubled;
        if (step_q == STEP_LAST) begin
          busy_q   <= 1'b0;
          subkey_q <= 128'd0;
          commit_q <= 1'b1;
        end
      end
    end
  end

endmodule
