module npl_rrc_pick_chk #(
    parameter SESSIONS = 8
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [   SESSIONS-1:0] sess_valid,
    input logic [SESSIONS*40-1:0] sess_time,
    input logic                   pick_any,
    input logic [            2:0] pick_index,
    input logic [           39:0] pick_time
);

  localparam int LATENCY = 3;

  logic [   SESSIONS-1:0] valid_past   [LATENCY];
  logic [SESSIONS*40-1:0] time_past    [LATENCY];
  logic [            1:0] warm;
  logic [            7:0] valid_oldest;

  assign valid_oldest = 8'(valid_past[LATENCY-1]);

  // The state drawn at random can break a property at an edge before the testbench
  // drives the reset, so the checks start at the first edge seen in reset.
  logic armed;

  initial begin
    armed = 1'b0;
    do @(posedge clk); while (rst_n !== 1'b0);
    armed = 1'b1;
  end

  // inputs of the last three cycles, and cycles since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm <= '0;
      for (int k = 0; k < LATENCY; k++) valid_past[k] <= '0;
    end else begin
      if (warm != 2'(LATENCY)) warm <= warm + 2'd1;
      valid_past[0] <= sess_valid;
      time_past[0]  <= sess_time;
      for (int k = 1; k < LATENCY; k++) begin
        valid_past[k] <= valid_past[k-1];
        time_past[k]  <= time_past[k-1];
      end
    end
  end

  a_any :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      (warm == 2'(LATENCY)) |-> (pick_any == |valid_past[LATENCY-1]))
  else $error("%m: any-valid does not match the inputs of %0d cycles before", LATENCY);

  a_index_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      (warm == 2'(LATENCY)) && pick_any |->
      ({29'd0, pick_index} < SESSIONS) && valid_oldest[pick_index])
  else $error("%m: session %0d picked but not valid", pick_index);

  a_time :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      (warm == 2'(LATENCY)) && pick_any |->
      (pick_time == time_past[LATENCY-1][pick_index*40+:40]))
  else $error("%m: time of session %0d does not match its input", pick_index);

  a_reset_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (warm != 2'(LATENCY)) |-> !pick_any)
  else $error("%m: pick from before the reset");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !$isunknown(pick_any))
  else $error("%m: any-valid unknown");

endmodule

bind npl_rrc_pick npl_rrc_pick_chk #(
    .SESSIONS(SESSIONS)
) u_npl_rrc_pick_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .sess_valid(sess_valid),
    .sess_time (sess_time),
    .pick_any  (pick_any),
    .pick_index(pick_index),
    .pick_time (pick_time)
);
