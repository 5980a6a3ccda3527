module npl_rrc_tof_chk (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic abort,
    input logic busy,
    input logic done
);

  localparam int LATENCY = 53;

  logic       open;
  logic [7:0] age;
  logic       accepted;

  assign accepted = start && !busy && !abort;

  // The state drawn at random can break a property at an edge before the testbench
  // drives the reset, so the checks start at the first edge seen in reset.
  logic armed;

  initial begin
    armed = 1'b0;
    do @(posedge clk); while (rst_n !== 1'b0);
    armed = 1'b1;
  end

  // one run in flight, aged from its start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open <= 1'b0;
      age  <= '0;
    end else if (accepted) begin
      open <= 1'b1;
      age  <= 8'd1;
    end else if (abort || done) begin
      open <= 1'b0;
      age  <= '0;
    end else if (open) begin
      age <= age + 8'd1;
    end
  end

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) start |-> !busy)
  else $error("%m: start while busy");

  a_done_open :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) done |-> open && !busy)
  else $error("%m: done without a run in flight");

  a_done_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) open |-> (done == (age == 8'(LATENCY))))
  else $error("%m: done after %0d cycles", age);

  a_done_single :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) done |=> !done)
  else $error("%m: done longer than a cycle");

  a_busy_open :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) busy |-> open)
  else $error("%m: busy without a run");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !$isunknown({busy, done}))
  else $error("%m: control output unknown");

endmodule

bind npl_rrc_tof npl_rrc_tof_chk u_npl_rrc_tof_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .start(tof_start),
    .abort(tof_abort),
    .busy (tof_busy),
    .done (tof_done)
);
