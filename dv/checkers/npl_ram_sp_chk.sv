module npl_ram_sp_chk #(
    parameter REQ_W = 1
) (
    input logic             clk,
    input logic [REQ_W-1:0] req,
    input logic             en
);

  // The wrapper has no reset. The state drawn at random before the first clock edge
  // can request anything, so the checks start once the design has seen two edges.
  logic armed;

  initial begin
    armed = 1'b0;
    repeat (3) @(posedge clk);
    armed = 1'b1;
  end

  // one access a cycle
  a_one_access :
  assert property (@(posedge clk) disable iff (!armed) $onehot0(req))
  else $error("%m: %0d accesses in one cycle (req %b)", $countones(req), req);

  a_en_requested :
  assert property (@(posedge clk) disable iff (!armed) en |-> (req != '0))
  else $error("%m: enable without a request");

  a_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(en))
  else $error("%m: enable unknown");

endmodule

bind npl_ram_sp npl_ram_sp_chk #(
    .REQ_W(REQ_W)
) u_ram_sp_chk (
    .clk(clk),
    .req(req),
    .en (en)
);
