module npl_cir_ctl #(
    parameter CIR_TAPS = 1016,
    parameter EXP_W    = 4,
    parameter LEN_W    = 11,
    parameter NSTS_W   = 7
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               srst,
    input  wire               vld_s0,
    input  wire               start0,
    input  wire               start1,
    input  wire               end0,
    input  wire               end1,
    input  wire               phase_search,
    input  wire               phase_accum,
    input  wire               in_sts_phase,
    input  wire               run_search,
    input  wire               run_accum,
    input  wire               run_sts,
    input  wire               commit_vld_s0,
    input  wire               commit_s0,
    input  wire [ NSTS_W-1:0] nsts,
    input  wire [  LEN_W-1:0] sym_len,
    input  wire [        1:0] half_hit,
    output reg  [        1:0] grp_act,
    output reg  [        3:0] grp_mode,
    output reg  [        1:0] grp_first,
    output reg  [        1:0] grp_shift,
    output reg  [2*EXP_W-1:0] grp_exp,
    output reg  [        1:0] grp_copy,
    output reg  [        1:0] grp_commit,
    output reg  [        1:0] rd_copy,
    output reg  [        1:0] rd_copy_n,
    output reg  [  EXP_W-1:0] exp_pre,
    output reg  [  EXP_W-1:0] exp_sts,
    output reg  [        7:0] count_pre,
    output reg  [        7:0] count_sts,
    output reg  [  LEN_W-1:0] len_pre,
    output reg  [  LEN_W-1:0] len_sts
);

  localparam [1:0] MODE_NONE = 2'd0;
  localparam [1:0] MODE_SEARCH = 2'd1;
  localparam [1:0] MODE_ACC = 2'd2;
  localparam [1:0] MODE_STS = 2'd3;

  reg [1:0] first;
  reg [1:0] shift_pending;
  reg [1:0] half_seen;
  reg search_first;
  reg pass_act;
  reg [1:0] pass_mode;
  reg pass_commit;
  reg pass_shift;
  reg [EXP_W-1:0] pass_exp;

  reg [1:0] first_n;
  reg [1:0] shift_pending_n;
  reg [1:0] half_clear;
  reg [EXP_W-1:0] exp_pre_n;
  reg [EXP_W-1:0] exp_sts_n;
  reg [7:0] count_pre_n;
  reg [7:0] count_sts_n;
  reg search_first_n;
  reg pass_act_n;
  reg [1:0] pass_mode_n;
  reg pass_commit_n;
  reg pass_shift_n;
  reg [EXP_W-1:0] pass_exp_n;

  wire [1:0] new_mode = phase_search ? MODE_SEARCH :
                        phase_accum ? MODE_ACC :
                        (in_sts_phase && (count_sts < {{(8 - NSTS_W) {1'b0}}, nsts})) ? MODE_STS : MODE_NONE;

  wire mode_holds = (pass_mode == MODE_SEARCH && phase_search) ||
                    (pass_mode == MODE_ACC && phase_accum) ||
                    (pass_mode == MODE_STS && in_sts_phase);

  integer g;
  reg grp_start;
  reg grp_end;
  reg [EXP_W-1:0] bank_exp;
  reg bank_sel;

  // Pass control, group 0 then group 1 of a beat. A pass reads the current copy and always writes the other
  // one. The copies swap only when the symbol is committed, so an uncommitted symbol leaves the bank as it
  // was. Half-scale hits of the last beats of a pass can arrive after the next pass has taken its shift, and
  // they then count toward the decision after it. The saturating add covers that case.
  always @(*) begin
    rd_copy_n       = rd_copy;
    first_n         = first;
    shift_pending_n = shift_pending;
    half_clear      = 2'b00;
    exp_pre_n       = exp_pre;
    exp_sts_n       = exp_sts;
    count_pre_n     = count_pre;
    count_sts_n     = count_sts;
    search_first_n  = search_first;
    pass_act_n      = pass_act && mode_holds;
    pass_mode_n     = pass_mode;
    pass_commit_n   = pass_commit || (commit_vld_s0 && commit_s0);
    pass_shift_n    = pass_shift;
    pass_exp_n      = pass_exp;
    grp_act         = 2'b00;
    grp_mode        = 4'd0;
    grp_exp         = {2 * EXP_W{1'b0}};
    bank_exp        = {EXP_W{1'b0}};
    bank_sel        = 1'b0;
    grp_first       = 2'b00;
    grp_shift       = 2'b00;
    grp_copy        = 2'b00;
    grp_commit      = 2'b00;

    if (run_search) search_first_n = 1'b1;
    if (run_accum) begin
      first_n[0]         = 1'b1;
      shift_pending_n[0] = 1'b0;
      exp_pre_n          = {EXP_W{1'b0}};
      count_pre_n        = 8'd0;
      half_clear[0]      = 1'b1;
    end
    if (run_sts) begin
      first_n[1]         = 1'b1;
      shift_pending_n[1] = 1'b0;
      exp_sts_n          = {EXP_W{1'b0}};
      count_sts_n        = 8'd0;
      half_clear[1]      = 1'b1;
    end

    for (g = 0; g < 2; g = g + 1) begin
      grp_start = (g == 0) ? start0 : start1;
      grp_end   = (g == 0) ? end0 : end1;

      if (grp_start) begin
        pass_act_n = (new_mode != MODE_NONE);
        pass_mode_n = new_mode;
        pass_commit_n = (new_mode != MODE_ACC);
        bank_sel = (new_mode == MODE_STS);
        bank_exp = bank_sel ? exp_sts_n : exp_pre_n;
        pass_shift_n = (new_mode != MODE_SEARCH) && !first_n[bank_sel] && shift_pending_n[bank_sel];
        pass_exp_n    = (new_mode == MODE_SEARCH) ? {EXP_W{1'b0}} : bank_exp + {{(EXP_W - 1) {1'b0}}, pass_shift_n};
      end

      bank_sel                = (pass_mode_n == MODE_STS);
      grp_act[g]              = vld_s0 && pass_act_n;
      grp_mode[2*g+:2]        = pass_mode_n;
      grp_first[g]            = (pass_mode_n == MODE_SEARCH) ? search_first_n : first_n[bank_sel];
      grp_shift[g]            = pass_shift_n;
      grp_exp[EXP_W*g+:EXP_W] = pass_exp_n;
      grp_copy[g]             = rd_copy_n[bank_sel];
      grp_commit[g]           = pass_commit_n;

      if (grp_end && pass_act_n) begin
        if (pass_mode_n == MODE_SEARCH) begin
          rd_copy_n      = {2{~rd_copy_n[0]}};
          search_first_n = 1'b0;
        end else if (pass_commit_n) begin
          rd_copy_n[bank_sel]       = ~rd_copy_n[bank_sel];
          first_n[bank_sel]         = 1'b0;
          shift_pending_n[bank_sel] = half_seen[bank_sel];
          if (bank_sel) begin
            exp_sts_n   = pass_exp_n;
            count_sts_n = count_sts_n + 1'b1;
          end else begin
            exp_pre_n   = pass_exp_n;
            count_pre_n = count_pre_n + 1'b1;
          end
        end
        if (pass_mode_n != MODE_SEARCH) half_clear[bank_sel] = 1'b1;
        pass_act_n = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_copy       <= 2'b00;
      first         <= 2'b11;
      shift_pending <= 2'b00;
      half_seen     <= 2'b00;
      exp_pre       <= {EXP_W{1'b0}};
      exp_sts       <= {EXP_W{1'b0}};
      count_pre     <= 8'd0;
      count_sts     <= 8'd0;
      len_pre       <= 11'd508;
      len_sts       <= CIR_TAPS[LEN_W-1:0];
      search_first  <= 1'b1;
      pass_act      <= 1'b0;
      pass_mode     <= MODE_NONE;
      pass_commit   <= 1'b0;
      pass_shift    <= 1'b0;
      pass_exp      <= {EXP_W{1'b0}};
    end else if (srst) begin
      first        <= 2'b11;
      half_seen    <= 2'b00;
      search_first <= 1'b1;
      pass_act     <= 1'b0;
      pass_mode    <= MODE_NONE;
      pass_commit  <= 1'b0;
    end else begin
      rd_copy       <= rd_copy_n;
      first         <= first_n;
      shift_pending <= shift_pending_n;
      exp_pre       <= exp_pre_n;
      exp_sts       <= exp_sts_n;
      count_pre     <= count_pre_n;
      count_sts     <= count_sts_n;
      search_first  <= search_first_n;
      pass_act      <= pass_act_n;
      pass_mode     <= pass_mode_n;
      pass_commit   <= pass_commit_n;
      pass_shift    <= pass_shift_n;
      pass_exp      <= pass_exp_n;
      if (run_search || run_accum) len_pre <= sym_len;
      if (run_search) len_sts <= sym_len;
      if (run_sts) len_sts <= CIR_TAPS[LEN_W-1:0];
      for (g = 0; g < 2; g = g + 1) begin
        if (half_clear[g]) half_seen[g] <= 1'b0;
        else if (half_hit[g]) half_seen[g] <= 1'b1;
      end
    end
  end

endmodule
