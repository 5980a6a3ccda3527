module npl_fp_joint #(
    parameter CIR_TAPS = 1016
) (
    clk,
    rst_n,
    stop,
    start,
    cfg_noise_start,
    cfg_noise_log2,
    cfg_win,
    cfg_pf,
    cfg_nf_sts,
    cfg_pf_sts,
    cfg_nf_joint,
    cfg_present,
    cfg_fallback,
    keep_vld,
    keep_tap,
    keep_peak_tap,
    keep_peak,
    keep_noise,
    read_back,
    rdata,
    rd,
    rd_bank,
    rd_row,
    busy,
    done,
    res_tap,
    res_frac,
    res_fp_pow,
    res_peak_tap,
    res_sts_tap,
    res_sts_time,
    res_sts_pow,
    res_sts_peak,
    res_present,
    res_verifiable,
    res_ref_pow,
    res_joint,
    res_shift
);

  `include "npl_defs.vh"

  localparam LANES = NPL_LANES;
  localparam CW = NPL_CIR_W;
  localparam WORD_W = 2 * CW;
  localparam POW_W = 2 * CW;
  localparam TAP_W = NPL_TAP_W;
  localparam ROWS = CIR_TAPS / 8;
  localparam ROW_W = TAP_W - 3;
  localparam SROW_W = ROW_W + 2;
  localparam STAP_W = TAP_W + 2;
  localparam Q_W = 30;
  localparam J_W = Q_W + 1;
  localparam INV_W = 17;
  localparam SHIFT_W = 6;
  localparam TIME_W = TAP_W + NPL_TICK_CHIP_LOG2 + 1;
  localparam DIFF_W = TAP_W + NPL_TICK_CHIP_LOG2 + 2;
  localparam CAP = 3 * LANES;
  localparam [2:0] PIPE_WAIT = 3'd7;

  localparam [1:0] KIND_SCAN = 2'd0;
  localparam [1:0] KIND_PEAKS = 2'd1;
  localparam [1:0] KIND_PASS = 2'd2;

  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_SCAN = 5'd1;
  localparam [4:0] ST_SCAN_END = 5'd2;
  localparam [4:0] ST_FLOOR = 5'd3;
  localparam [4:0] ST_PEAKS = 5'd4;
  localparam [4:0] ST_PEAKS_END = 5'd5;
  localparam [4:0] ST_FIT_PEAK = 5'd6;
  localparam [4:0] ST_FIT_MATCH = 5'd7;
  localparam [4:0] ST_SHIFT = 5'd8;
  localparam [4:0] ST_RECIP = 5'd9;
  localparam [4:0] ST_RECIP_WAIT = 5'd10;
  localparam [4:0] ST_LEVEL = 5'd11;
  localparam [4:0] ST_LEVEL_PRODUCT = 5'd12;
  localparam [4:0] ST_LEVEL_COMPARE = 5'd13;
  localparam [4:0] ST_PASS = 5'd14;
  localparam [4:0] ST_PASS_END = 5'd15;
  localparam [4:0] ST_PICK = 5'd16;
  localparam [4:0] ST_FIT_FIRST = 5'd17;
  localparam [4:0] ST_FIT_OWN = 5'd18;
  localparam [4:0] ST_DONE = 5'd19;

  input wire clk;
  input wire rst_n;
  input wire stop;
  input wire start;
  input wire [TAP_W-1:0] cfg_noise_start;
  input wire [3:0] cfg_noise_log2;
  input wire [7:0] cfg_win;
  input wire [7:0] cfg_pf;
  input wire [7:0] cfg_nf_sts;
  input wire [7:0] cfg_pf_sts;
  input wire [7:0] cfg_nf_joint;
  input wire [7:0] cfg_present;
  input wire [4:0] cfg_fallback;
  input wire keep_vld;
  input wire [TAP_W-1:0] keep_tap;
  input wire [TAP_W-1:0] keep_peak_tap;
  input wire [POW_W-1:0] keep_peak;
  input wire [POW_W-1:0] keep_noise;
  input wire read_back;
  input wire [LANES*WORD_W-1:0] rdata;
  output reg rd;
  output reg rd_bank;
  output reg [ROW_W-1:0] rd_row;
  output reg busy;
  output reg done;
  output reg [TAP_W-1:0] res_tap;
  output reg [NPL_FRAC_W-1:0] res_frac;
  output reg [POW_W-1:0] res_fp_pow;
  output reg [TAP_W-1:0] res_peak_tap;
  output reg [TAP_W-1:0] res_sts_tap;
  output reg signed [TIME_W-1:0] res_sts_time;
  output reg [POW_W-1:0] res_sts_pow;
  output reg [POW_W-1:0] res_sts_peak;
  output reg res_present;
  output reg res_verifiable;
  output reg [POW_W-1:0] res_ref_pow;
  output reg res_joint;
  output reg [1:0] res_shift;

  integer lane;
  integer index;

  reg [4:0] state;
  reg [1:0] kind;
  reg [ROW_W+1:0] issue_n;
  reg [ROW_W+1:0] issue_last;
  reg [ROW_W+1:0] ret_n;
  reg [2:0] drain;
  reg returned;
  wire settled = returned && drain == 3'd0;

  // rows of the pass
  reg signed [SROW_W-1:0] peak_row;
  reg signed [SROW_W-1:0] first_row;

  // read read_order: the scan reads every STS row, the peak reads two preamble and two STS rows from
  // peak_row, and the pass reads STS row first_row - 1 and then the STS and preamble rows of each row
  function [SROW_W:0] read_order;
    input [1:0] which;
    input [ROW_W+1:0] n;
    reg [ROW_W+1:0] half;
    begin
      half = (n - 1'b1) >> 1;
      case (which)
        KIND_SCAN: read_order = {NPL_BANK_STS, {2'b00, n[ROW_W-1:0]}};
        KIND_PEAKS: read_order = {n[1] ? NPL_BANK_STS : NPL_BANK_PRE, peak_row + $signed({{(SROW_W - 1) {1'b0}}, n[0]})};
        default: begin
          if (n == {(ROW_W + 2) {1'b0}}) read_order = {NPL_BANK_STS, first_row - 1'b1};
          else read_order = {n[0] ? NPL_BANK_STS : NPL_BANK_PRE, first_row + $signed(half[SROW_W-1:0])};
        end
      endcase
    end
  endfunction

  wire [SROW_W:0] issue_seq = read_order(kind, issue_n + 1'b1);
  wire [SROW_W:0] ret_seq = read_order(kind, ret_n);
  wire signed [SROW_W-1:0] issue_row = issue_seq[SROW_W-1:0];
  wire signed [SROW_W-1:0] ret_row = ret_seq[SROW_W-1:0];
  localparam signed [SROW_W-1:0] ROWS_SIGNED = ROWS[SROW_W-1:0];
  wire issue_inside = !issue_row[SROW_W-1] && issue_row < ROWS_SIGNED;
  wire ret_inside = !ret_row[SROW_W-1] && ret_row < ROWS_SIGNED;
  wire take = read_back && busy && !stop;

  // powers and normalized values of the returned rows
  wire [INV_W-1:0] inv_pre;
  wire [SHIFT_W-1:0] shift_pre;
  wire [LANES*INV_W-1:0] inv_sts;
  wire [LANES*SHIFT_W-1:0] shift_sts;
  wire pw_vld;
  wire pw_bank;
  wire [LANES*POW_W-1:0] pw_pow;
  wire [LANES*WORD_W-1:0] pw_raw;
  wire q_vld;
  wire q_bank;
  wire [LANES*Q_W-1:0] q_tap;
  wire [LANES*Q_W-1:0] q_pair;
  wire [LANES*WORD_W-1:0] q_raw;
  wire [Q_W-1:0] q_carry;

  npl_fp_norm #(
      .CW     (CW),
      .Q_W    (Q_W),
      .INV_W  (INV_W),
      .SHIFT_W(SHIFT_W)
  ) u_norm (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (stop),
      .in_vld   (take),
      .in_bank  (ret_seq[SROW_W]),
      .in_zero  (!ret_inside),
      .in_data  (rdata),
      .inv_pre  (inv_pre),
      .shift_pre(shift_pre),
      .inv_sts  (inv_sts),
      .shift_sts(shift_sts),
      .pw_vld   (pw_vld),
      .pw_bank  (pw_bank),
      .pw_pow   (pw_pow),
      .pw_raw   (pw_raw),
      .q_vld    (q_vld),
      .q_bank   (q_bank),
      .q_tap    (q_tap),
      .q_pair   (q_pair),
      .q_raw    (q_raw),
      .q_carry  (q_carry)
  );

  // row index and read count of each returned row, in step with the power and normalized stages
  reg signed [SROW_W-1:0] row_line[0:3];
  reg [1:0] count_line[0:1];

  always @(posedge clk) begin
    row_line[0]   <= ret_row;
    row_line[1]   <= row_line[0];
    row_line[2]   <= row_line[1];
    row_line[3]   <= row_line[2];
    count_line[0] <= ret_n[1:0];
    count_line[1] <= count_line[0];
  end

  wire signed [SROW_W-1:0] pw_row = row_line[1];
  wire signed [SROW_W-1:0] q_row = row_line[3];

  // scan: STS peak, residue floors and the strongest STS tap near the preamble peak
  wire [POW_W-1:0] sts_peak;
  wire [TAP_W-1:0] sts_peak_tap;
  wire [TAP_W-1:0] match_tap;
  wire [LANES*POW_W-1:0] floor_near_flat;

  npl_fp_joint_scan #(
      .CIR_TAPS(CIR_TAPS),
      .CW      (CW),
      .SROW_W  (SROW_W)
  ) u_scan (
      .clk            (clk),
      .rst_n          (rst_n),
      .stop           (stop),
      .clear          (state == ST_IDLE && start),
      .take           (pw_vld && kind == KIND_SCAN && busy && !stop),
      .pw_row         (pw_row),
      .pw_pow         (pw_pow),
      .cfg_noise_start(cfg_noise_start),
      .cfg_noise_log2 (cfg_noise_log2),
      .keep_peak_tap  (keep_peak_tap),
      .sts_peak       (sts_peak),
      .sts_peak_tap   (sts_peak_tap),
      .match_tap      (match_tap),
      .floor_near_flat(floor_near_flat)
  );

  // control
  reg signed [6:0] fit_phi_peak;
  reg signed [6:0] fit_phi_match;
  reg signed [1:0] shift;
  wire recip_done;
  wire recip_last;
  wire [J_W-1:0] thr_joint;
  wire [Q_W-1:0] thr_own;
  wire joint;
  wire peak_present;
  wire [STAP_W-1:0] low_joint;
  wire [STAP_W-1:0] low_own;
  wire [TAP_W-1:0] own_peak;
  wire [SROW_W-1:0] pass_low_row;
  wire [SROW_W-1:0] pass_span;

  // reciprocals of the floors, levels and thresholds of the pass
  npl_fp_joint_level #(
      .CIR_TAPS(CIR_TAPS),
      .CW      (CW),
      .Q_W     (Q_W),
      .INV_W   (INV_W),
      .SHIFT_W (SHIFT_W),
      .SROW_W  (SROW_W)
  ) u_level (
      .clk            (clk),
      .rst_n          (rst_n),
      .stop           (stop),
      .floor_load     (state == ST_SCAN_END && settled),
      .recip_clear    (state == ST_SHIFT),
      .recip_issue    (state == ST_RECIP),
      .recip_wait     (state == ST_RECIP_WAIT),
      .level_load     (state == ST_LEVEL),
      .product_load   (state == ST_LEVEL_PRODUCT),
      .compare_load   (state == ST_LEVEL_COMPARE),
      .thr_load       (state == ST_PASS),
      .floor_near_flat(floor_near_flat),
      .keep_vld       (keep_vld),
      .keep_peak_tap  (keep_peak_tap),
      .keep_peak      (keep_peak),
      .keep_noise     (keep_noise),
      .sts_peak       (sts_peak),
      .sts_peak_tap   (sts_peak_tap),
      .shift          (shift),
      .cfg_win        (cfg_win),
      .cfg_pf         (cfg_pf),
      .cfg_pf_sts     (cfg_pf_sts),
      .cfg_nf_sts     (cfg_nf_sts),
      .cfg_nf_joint   (cfg_nf_joint),
      .cfg_present    (cfg_present),
      .cfg_fallback   (cfg_fallback),
      .recip_done     (recip_done),
      .recip_last     (recip_last),
      .inv_pre        (inv_pre),
      .shift_pre      (shift_pre),
      .inv_sts        (inv_sts),
      .shift_sts      (shift_sts),
      .thr_joint      (thr_joint),
      .thr_own        (thr_own),
      .joint          (joint),
      .peak_present   (peak_present),
      .low_joint      (low_joint),
      .low_own        (low_own),
      .own_peak       (own_peak),
      .pass_low_row   (pass_low_row),
      .pass_span      (pass_span)
  );

  // pass datapath: joint and STS statistics, edge searches and the latched rows around each edge
  wire pass_push = q_vld && kind == KIND_PASS && busy && !stop;
  wire pass_pending;
  wire [WORD_W-1:0] ref_raw;
  wire [2:0] edge_joint;
  wire [2:0] edge_own;
  wire signed [SROW_W-1:0] cap_joint_row;
  wire signed [SROW_W-1:0] cap_own_row;
  wire [CAP*J_W-1:0] cap_sum_flat;
  wire [CAP*Q_W-1:0] cap_q_flat;
  wire [CAP*Q_W-1:0] cap_qp_flat;
  wire [CAP*WORD_W-1:0] cap_pre_flat;
  wire [CAP*WORD_W-1:0] cap_sts_flat;
  wire [CAP*Q_W-1:0] cap_own_q_flat;
  wire [CAP*WORD_W-1:0] cap_own_sts_flat;
  wire [WORD_W-1:0] cap_pre[0:CAP-1];
  wire [WORD_W-1:0] cap_sts[0:CAP-1];
  wire [WORD_W-1:0] cap_own_sts[0:CAP-1];

  npl_fp_joint_pass #(
      .CW      (CW),
      .Q_W     (Q_W),
      .SROW_W  (SROW_W),
      .CIR_TAPS(CIR_TAPS)
  ) u_pass (
      .clk             (clk),
      .rst_n           (rst_n),
      .stop            (stop),
      .start           (start),
      .push            (pass_push),
      .in_bank         (q_bank),
      .in_row          (q_row),
      .in_tap          (q_tap),
      .in_pair         (q_pair),
      .in_raw          (q_raw),
      .in_carry        (q_carry),
      .first_row       (first_row),
      .shift           (shift),
      .joint           (joint),
      .keep_tap        (keep_tap),
      .keep_peak_tap   (keep_peak_tap),
      .own_peak        (own_peak),
      .low_joint       (low_joint),
      .low_own         (low_own),
      .thr_joint       (thr_joint),
      .thr_own         (thr_own),
      .pending         (pass_pending),
      .ref_raw         (ref_raw),
      .edge_joint      (edge_joint),
      .edge_own        (edge_own),
      .cap_joint_row   (cap_joint_row),
      .cap_own_row     (cap_own_row),
      .cap_sum_flat    (cap_sum_flat),
      .cap_q_flat      (cap_q_flat),
      .cap_qp_flat     (cap_qp_flat),
      .cap_pre_flat    (cap_pre_flat),
      .cap_sts_flat    (cap_sts_flat),
      .cap_own_q_flat  (cap_own_q_flat),
      .cap_own_sts_flat(cap_own_sts_flat)
  );

  genvar slot;
  generate
    for (slot = 0; slot < CAP; slot = slot + 1) begin : g_cap
      assign cap_pre[slot] = cap_pre_flat[slot*WORD_W+:WORD_W];
      assign cap_sts[slot] = cap_sts_flat[slot*WORD_W+:WORD_W];
      assign cap_own_sts[slot] = cap_own_sts_flat[slot*WORD_W+:WORD_W];
    end
  endgenerate

  // anchor and presence picks on the latched rows
  wire [4:0] pick_joint;
  wire [4:0] pick_own;
  wire [4:0] pick_present;
  wire present_taps;
  wire [STAP_W-1:0] joint_tap_pick;
  wire [STAP_W-1:0] own_tap_pick;
  reg [4:0] first_slot;
  reg [4:0] own_slot;

  npl_fp_joint_pick #(
      .CIR_TAPS(CIR_TAPS),
      .Q_W     (Q_W),
      .SROW_W  (SROW_W)
  ) u_pick (
      .joint         (joint),
      .edge_joint    (edge_joint),
      .edge_own      (edge_own),
      .cap_joint_row (cap_joint_row),
      .cap_own_row   (cap_own_row),
      .first_slot    (first_slot),
      .own_slot      (own_slot),
      .cap_sum_flat  (cap_sum_flat),
      .cap_q_flat    (cap_q_flat),
      .cap_qp_flat   (cap_qp_flat),
      .cap_own_q_flat(cap_own_q_flat),
      .cfg_present   (cfg_present),
      .pick_joint    (pick_joint),
      .pick_own      (pick_own),
      .pick_present  (pick_present),
      .present_taps  (present_taps),
      .joint_tap_pick(joint_tap_pick),
      .own_tap_pick  (own_tap_pick)
  );

  function [POW_W-1:0] tap_power;
    input [WORD_W-1:0] tap;
    reg signed [POW_W-1:0] square_i;
    reg signed [POW_W-1:0] square_q;
    begin
      square_i  = $signed(tap[0+:CW]) * $signed(tap[0+:CW]);
      square_q  = $signed(tap[CW+:CW]) * $signed(tap[CW+:CW]);
      tap_power = square_i + square_q;
    end
  endfunction

  // sub-chip fits, one at a time on five latched taps
  reg fit_go;
  reg [5*CW-1:0] fit_i;
  reg [5*CW-1:0] fit_q;
  wire fit_done;
  wire [6:0] fit_phi;
  reg [WORD_W-1:0] peak_pre_taps[0:2*LANES-1];
  reg [WORD_W-1:0] peak_sts_taps[0:2*LANES-1];
  wire peak_take = pw_vld && kind == KIND_PEAKS && busy && !stop;

  always @(posedge clk) begin
    if (peak_take) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (!count_line[1][1]) peak_pre_taps[{count_line[1][0], lane[2:0]}] <= pw_raw[lane*WORD_W+:WORD_W];
        else peak_sts_taps[{count_line[1][0], lane[2:0]}] <= pw_raw[lane*WORD_W+:WORD_W];
      end
    end
  end

  npl_fp_interp #(
      .CW(CW)
  ) u_interp (
      .clk  (clk),
      .rst_n(rst_n),
      .srst (stop),
      .go   (fit_go),
      .h_i  (fit_i),
      .h_q  (fit_q),
      .done (fit_done),
      .phi  (fit_phi)
  );

  reg [STAP_W-1:0] peak_base;
  reg signed [DIFF_W-1:0] peak_difference;
  reg [DIFF_W-1:0] difference_size;
  wire signed [STAP_W-1:0] peak_row_next = ($signed({2'b00, keep_peak_tap}) - 12'sd4) >>> 3;
  wire [STAP_W-1:0] peak_offset = {2'b00, keep_peak_tap} - peak_base - 12'd2;
  wire [STAP_W-1:0] match_offset = {2'b00, match_tap} - peak_base - 12'd2;
  wire [3:0] peak_slot = peak_offset[3:0];
  wire [3:0] match_slot = match_offset[3:0];

  always @(*) begin
    peak_base = {peak_row, 3'd0};
    peak_difference = $signed({2'b00, match_tap, 7'd0}) + {{(DIFF_W - 7) {fit_phi_match[6]}}, fit_phi_match} -
        $signed({2'b00, keep_peak_tap, 7'd0}) - {{(DIFF_W - 7) {fit_phi_peak[6]}}, fit_phi_peak};
    difference_size = peak_difference[DIFF_W-1] ? -peak_difference : peak_difference;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= ST_IDLE;
      kind           <= KIND_SCAN;
      busy           <= 1'b0;
      done           <= 1'b0;
      rd             <= 1'b0;
      rd_bank        <= NPL_BANK_STS;
      rd_row         <= {ROW_W{1'b0}};
      issue_n        <= {(ROW_W + 2) {1'b0}};
      issue_last     <= {(ROW_W + 2) {1'b0}};
      ret_n          <= {(ROW_W + 2) {1'b0}};
      drain          <= 3'd0;
      returned       <= 1'b0;
      peak_row       <= {SROW_W{1'b0}};
      first_row      <= {SROW_W{1'b0}};
      fit_phi_peak   <= 7'sd0;
      fit_phi_match  <= 7'sd0;
      shift          <= 2'sd0;
      first_slot     <= 5'd0;
      own_slot       <= 5'd0;
      fit_go         <= 1'b0;
      fit_i          <= {(5 * CW) {1'b0}};
      fit_q          <= {(5 * CW) {1'b0}};
      res_tap        <= {TAP_W{1'b0}};
      res_frac       <= {NPL_FRAC_W{1'b0}};
      res_fp_pow     <= {POW_W{1'b0}};
      res_peak_tap   <= {TAP_W{1'b0}};
      res_sts_tap    <= {TAP_W{1'b0}};
      res_sts_time   <= {TIME_W{1'b0}};
      res_sts_pow    <= {POW_W{1'b0}};
      res_sts_peak   <= {POW_W{1'b0}};
      res_present    <= 1'b0;
      res_verifiable <= 1'b0;
      res_ref_pow    <= {POW_W{1'b0}};
      res_joint      <= 1'b0;
      res_shift      <= 2'd0;
    end else if (stop) begin
      state     <= ST_IDLE;
      busy      <= 1'b0;
      done      <= 1'b0;
      rd        <= 1'b0;
      fit_go    <= 1'b0;
    end else begin
      done      <= 1'b0;
      fit_go    <= 1'b0;
      if (take) ret_n <= ret_n + 1'b1;
      if (take && ret_n == issue_last) begin
        returned <= 1'b1;
        drain    <= PIPE_WAIT;
      end else if (drain != 3'd0) begin
        drain <= drain - 1'b1;
      end

      // read issue, one row a cycle
      if (rd) begin
        if (issue_n == issue_last) begin
          rd <= 1'b0;
        end else begin
          issue_n <= issue_n + 1'b1;
        end
      end
      if (rd && issue_n != issue_last) begin
        rd_bank <= issue_seq[SROW_W];
        rd_row  <= issue_inside ? issue_row[ROW_W-1:0] : {ROW_W{1'b0}};
      end

      case (state)
        ST_IDLE: begin
          if (start) begin
            state        <= ST_SCAN;
            busy         <= 1'b1;
            kind         <= KIND_SCAN;
            issue_n      <= {(ROW_W + 2) {1'b0}};
            issue_last   <= ROWS[ROW_W+1:0] - 1'b1;
            ret_n        <= {(ROW_W + 2) {1'b0}};
            returned     <= 1'b0;
            rd           <= 1'b1;
            rd_bank      <= NPL_BANK_STS;
            rd_row       <= {ROW_W{1'b0}};
          end
        end

        ST_SCAN: if (!rd) state <= ST_SCAN_END;

        ST_SCAN_END: begin
          if (settled) state <= ST_FLOOR;
        end

        ST_FLOOR: begin
          peak_row <= peak_row_next[SROW_W-1:0];
          state    <= ST_PEAKS;
        end

        ST_PEAKS: begin
          kind       <= KIND_PEAKS;
          issue_n    <= {(ROW_W + 2) {1'b0}};
          issue_last <= 3;
          ret_n      <= {(ROW_W + 2) {1'b0}};
          returned   <= 1'b0;
          rd         <= 1'b1;
          rd_bank    <= NPL_BANK_PRE;
          rd_row     <= (peak_row >= 0) ? peak_row[ROW_W-1:0] : {ROW_W{1'b0}};
          state      <= ST_PEAKS_END;
        end

        ST_PEAKS_END: begin
          if (settled) begin
            state  <= ST_FIT_PEAK;
            fit_go <= 1'b1;
            for (index = 0; index < 5; index = index + 1) begin
              fit_i[index*CW+:CW] <= peak_pre_taps[peak_slot+index[3:0]][0+:CW];
              fit_q[index*CW+:CW] <= peak_pre_taps[peak_slot+index[3:0]][CW+:CW];
            end
          end
        end

        ST_FIT_PEAK: begin
          if (fit_done) begin
            fit_phi_peak <= fit_phi;
            state        <= ST_FIT_MATCH;
            fit_go       <= 1'b1;
            for (index = 0; index < 5; index = index + 1) begin
              fit_i[index*CW+:CW] <= peak_sts_taps[match_slot+index[3:0]][0+:CW];
              fit_q[index*CW+:CW] <= peak_sts_taps[match_slot+index[3:0]][CW+:CW];
            end
          end
        end

        ST_FIT_MATCH: begin
          if (fit_done) begin
            fit_phi_match <= fit_phi;
            state         <= ST_SHIFT;
          end
        end

        ST_SHIFT: begin
          if (!keep_vld || difference_size < 64) shift <= 2'sd0;
          else shift <= peak_difference[DIFF_W-1] ? -2'sd1 : 2'sd1;
          state <= ST_RECIP;
        end

        ST_RECIP: state <= ST_RECIP_WAIT;

        ST_RECIP_WAIT: begin
          if (recip_done) state <= recip_last ? ST_LEVEL : ST_RECIP;
        end

        ST_LEVEL: state <= ST_LEVEL_PRODUCT;

        ST_LEVEL_PRODUCT: state <= ST_LEVEL_COMPARE;

        ST_LEVEL_COMPARE: state <= ST_PASS;

        ST_PASS: begin
          first_row  <= $signed(pass_low_row) - 1'b1;
          kind       <= KIND_PASS;
          issue_n    <= {(ROW_W + 2) {1'b0}};
          issue_last <= {pass_span[ROW_W:0], 1'b0};
          ret_n      <= {(ROW_W + 2) {1'b0}};
          returned   <= 1'b0;
          rd         <= 1'b1;
          rd_bank    <= NPL_BANK_STS;
          rd_row     <= (pass_low_row >= 9'd2) ? pass_low_row[ROW_W-1:0] - 7'd2 : {ROW_W{1'b0}};
          state      <= ST_PASS_END;
        end

        ST_PASS_END: begin
          if (settled && !pass_pending) begin
            first_slot <= pick_joint;
            own_slot   <= pick_own;
            state      <= ST_PICK;
          end
        end

        ST_PICK: begin
          res_tap      <= joint_tap_pick[TAP_W-1:0];
          res_sts_tap  <= own_tap_pick[TAP_W-1:0];
          res_fp_pow   <= tap_power(cap_pre[first_slot]);
          res_sts_pow  <= tap_power(cap_sts[pick_present]);
          res_present  <= present_taps;
          res_verifiable <= peak_present;
          res_ref_pow  <= tap_power(ref_raw);
          state        <= ST_FIT_FIRST;
          fit_go       <= 1'b1;
          for (index = 0; index < 5; index = index + 1) begin
            fit_i[index*CW+:CW] <= cap_pre[first_slot-5'd2+index[4:0]][0+:CW];
            fit_q[index*CW+:CW] <= cap_pre[first_slot-5'd2+index[4:0]][CW+:CW];
          end
        end

        ST_FIT_FIRST: begin
          if (fit_done) begin
            res_frac <= fit_phi;
            state    <= ST_FIT_OWN;
            fit_go   <= 1'b1;
            for (index = 0; index < 5; index = index + 1) begin
              fit_i[index*CW+:CW] <= cap_own_sts[own_slot-5'd2+index[4:0]][0+:CW];
              fit_q[index*CW+:CW] <= cap_own_sts[own_slot-5'd2+index[4:0]][CW+:CW];
            end
          end
        end

        ST_FIT_OWN: begin
          if (fit_done) begin
            res_sts_time <= $signed({1'b0, res_sts_tap, 7'd0}) + $signed({{(TIME_W - 7) {fit_phi[6]}}, fit_phi});
            if (!keep_vld) begin
              res_tap  <= res_sts_tap;
              res_frac <= fit_phi;
            end
            state <= ST_DONE;
          end
        end

        ST_DONE: begin
          state        <= ST_IDLE;
          busy         <= 1'b0;
          done         <= 1'b1;
          res_peak_tap <= sts_peak_tap;
          res_sts_peak <= sts_peak;
          res_joint    <= joint;
          res_shift    <= shift;
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  // Upper bits of these are zero or sign by construction.
  wire unused_bits = &{1'b0, pw_bank, joint_tap_pick[STAP_W-1:TAP_W], own_tap_pick[STAP_W-1:TAP_W], pass_span[SROW_W-1],
                       peak_row_next[STAP_W-1:SROW_W], peak_offset[STAP_W-1:4], match_offset[STAP_W-1:4]};

endmodule
