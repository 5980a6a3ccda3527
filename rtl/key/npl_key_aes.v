module npl_key_aes (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         clear,
    input  wire         start,
    input  wire [127:0] key,
    input  wire [127:0] din,
    output wire         busy,
    output wire         last,
    output wire [127:0] dout
);

  localparam ROUND_W = 4;
  localparam [ROUND_W-1:0] ROUND_FIRST = 4'd1;
  localparam [ROUND_W-1:0] ROUND_LAST = 4'd10;
  localparam [7:0] RCON_FIRST = 8'h01;

  reg  [      127:0] state_q;
  reg  [      127:0] round_key_q;
  reg  [        7:0] rcon_q;
  reg  [ROUND_W-1:0] round_q;
  reg                busy_q;

  wire [      127:0] expand_in;
  wire [        7:0] rcon_in;
  wire [       31:0] sub_word;
  wire [      127:0] next_key;
  wire [      127:0] sub_state;
  wire [      127:0] shift_state;
  wire [      127:0] mix_state;
  wire [      127:0] round_out;

  function [7:0] xtime;
    input [7:0] value;
    begin
      xtime = {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
    end
  endfunction

  function [31:0] mix_column;
    input [31:0] column;
    reg [7:0] a0, a1, a2, a3;
    begin
      a0 = column[31:24];
      a1 = column[23:16];
      a2 = column[15:8];
      a3 = column[7:0];
      mix_column = {
        xtime(a0) ^ xtime(a1) ^ a1 ^ a2 ^ a3,
        a0 ^ xtime(a1) ^ xtime(a2) ^ a2 ^ a3,
        a0 ^ a1 ^ xtime(a2) ^ xtime(a3) ^ a3,
        xtime(a0) ^ a0 ^ a1 ^ a2 ^ xtime(a3)
      };
    end
  endfunction

  assign busy = busy_q;
  assign last = busy_q && (round_q == ROUND_LAST);

  // key schedule, shared between a new start and the running rounds
  assign expand_in = start ? key : round_key_q;
  assign rcon_in = start ? RCON_FIRST : rcon_q;

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin : g_key_sbox
      npl_key_sbox u_sbox (
          .din (expand_in[8*((byte_index+3)%4)+:8]),
          .dout(sub_word[8*byte_index+:8])
      );
    end
  endgenerate

  assign next_key[127:96] = expand_in[127:96] ^ sub_word ^ {rcon_in, 24'd0};
  assign next_key[95:64]  = expand_in[95:64] ^ next_key[127:96];
  assign next_key[63:32]  = expand_in[63:32] ^ next_key[95:64];
  assign next_key[31:0]   = expand_in[31:0] ^ next_key[63:32];

  // round datapath, byte k of the block sits at bits 127-8k
  generate
    for (byte_index = 0; byte_index < 16; byte_index = byte_index + 1) begin : g_state_sbox
      npl_key_sbox u_sbox (
          .din (state_q[127-8*byte_index-:8]),
          .dout(sub_state[127-8*byte_index-:8])
      );
      assign shift_state[127-8*byte_index-:8] =
          sub_state[127-8*(4*(((byte_index/4)+(byte_index%4))%4)+(byte_index%4))-:8];
    end
    for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin : g_mix
      assign mix_state[127-32*byte_index-:32] = mix_column(shift_state[127-32*byte_index-:32]);
    end
  endgenerate

  assign round_out = ((round_q == ROUND_LAST) ? shift_state : mix_state) ^ round_key_q;
  assign dout = round_out;

  // round sequencing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= 128'd0;
      round_key_q <= 128'd0;
      rcon_q <= 8'd0;
      round_q <= {ROUND_W{1'b0}};
      busy_q <= 1'b0;
    end else if (clear) begin
      state_q <= 128'd0;
      round_key_q <= 128'd0;
      rcon_q <= 8'd0;
      round_q <= {ROUND_W{1'b0}};
      busy_q <= 1'b0;
    end else if (start) begin
      state_q <= din ^ key;
      round_key_q <= next_key;
      rcon_q <= xtime(RCON_FIRST);
      round_q <= ROUND_FIRST;
      busy_q <= 1'b1;
    end else if (busy_q) begin
      state_q <= round_out;
      round_key_q <= next_key;
      rcon_q <= xtime(rcon_q);
      round_q <= round_q + 1'b1;
      busy_q <= !last;
    end
  end

endmodule
