module npl_rrc_aes_chk (
    input logic clk,
    input logic rst_n,
    input logic aes_start,
    input logic aes_flush,
    input logic aes_busy,
    input logic aes_done,
    input logic aes_error,
    input logic rrc_key_req,
    input logic key_rrc_gnt,
    input logic key_rrc_vld,
    input logic key_rrc_err
);

  logic open;
  logic owed;
  logic stale;
  logic accepted;
  logic response;

  assign accepted = aes_start && !aes_busy && !aes_flush;
  assign response = key_rrc_vld || key_rrc_err;

  // The state drawn at random can break a property at an edge before the testbench
  // drives the reset, so the checks start at the first edge seen in reset.
  logic armed;

  initial begin
    armed = 1'b0;
    do @(posedge clk); while (rst_n !== 1'b0);
    armed = 1'b1;
  end

  // request in flight, and a key response owed to this client
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open  <= 1'b0;
      owed  <= 1'b0;
      stale <= 1'b0;
    end else begin
      if (accepted) open <= 1'b1;
      else if (aes_flush || aes_done) open <= 1'b0;
      owed  <= key_rrc_gnt || (owed && !response);
      stale <= (aes_flush ? owed : stale) && !response;
    end
  end

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) aes_start |-> !aes_busy)
  else $error("%m: start while busy");

  a_done_open :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) aes_done |-> open && !aes_busy)
  else $error("%m: done without a request in flight");

  a_error_done :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) aes_error |-> aes_done)
  else $error("%m: error without done");

  a_req_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) rrc_key_req |-> aes_busy && !aes_flush)
  else $error("%m: key request outside a request in flight");

  a_one_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) key_rrc_gnt |-> !owed || response)
  else $error("%m: second key request granted while a response is owed");

  a_response_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) response |-> owed)
  else $error("%m: key response without a request");

  a_stale_held :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) rrc_key_req |-> !stale)
  else $error("%m: key request while a flushed request still owes its response");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !$isunknown(
      {aes_busy, aes_done, aes_error, rrc_key_req}
  ))
  else $error("%m: control output unknown");

endmodule

bind npl_rrc_aes npl_rrc_aes_chk u_npl_rrc_aes_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .aes_start  (aes_start),
    .aes_flush  (aes_flush),
    .aes_busy   (aes_busy),
    .aes_done   (aes_done),
    .aes_error  (aes_error),
    .rrc_key_req(rrc_key_req),
    .key_rrc_gnt(key_rrc_gnt),
    .key_rrc_vld(key_rrc_vld),
    .key_rrc_err(key_rrc_err)
);
