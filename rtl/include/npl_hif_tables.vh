// default preamble code, the m-sequence of x^7 + x^6 + 1: a 7-bit state starts at all
// ones, each step outputs state[6] and shifts left with state[6] ^ state[5] entering
// at bit 0; output bit 0 gives chip +1 and bit 1 gives chip -1, chip 0 first
localparam [NPL_CODE_MAX*NPL_TERN_W-1:0] NPL_CODE_DEFAULT =
    254'h1ddd7d7f7f75df57dff7ddf7d75d5fd577ff5ddfd7dd5d7fd5dd57d55d557fff;

// default sfd pattern 0 +1 0 -1 +1 0 0 -1, entry 0 first, entries 8 to 15 zero
localparam [NPL_SFD_MAX*NPL_TERN_W-1:0] NPL_SFD_DEFAULT = 32'h0000_C1C4;
