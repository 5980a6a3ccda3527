module npl_trk_accum (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clear,
    input  wire        restart,
    input  wire        accumulating,
    input  wire        add_go,
    input  wire [15:0] angle,
    input  wire [ 7:0] index,
    input  wire        go,
    input  wire        final_fit,
    input  wire [ 8:0] stepped_count,
    input  wire        zk_take,
    input  wire [ 7:0] zk_age,
    input  wire [ 8:0] half_symbol,
    input  wire [ 7:0] sfd_index,
    input  wire [ 3:0] lead,
    input  wire [16:0] recip_mant,
    input  wire [ 4:0] recip_shift,
    input  wire [ 2:0] spread_log2,
    input  wire [67:0] mul_p,
    output wire [49:0] fit_mul_a,
    output wire [17:0] fit_mul_b,
    output wire        fit_owns,
    output wire [49:0] solve_mul_a,
    output wire [17:0] solve_mul_b,
    output wire        solve_owns,
    output wire        recip_fit,
    output wire        fit_done,
    output wire [ 8:0] fit_count,
    output wire        step_due,
    output wire        done,
    output wire [23:0] freq_step,
    output wire [31:0] phase_step,
    output wire [31:0] slope_report
);

  // samples from the centre of a correlation window to its z_k, less half a symbol
  localparam [9:0] ZK_LATENCY = 10'd160;

  reg  [ 7:0] fit_age;
  wire [15:0] fit_sum_x;
  wire [23:0] fit_sum_xx;
  wire [49:0] fit_slope;
  wire        fit_solve_go;
  wire        fit_adjust_go;
  wire [33:0] fit_adjust_y;
  wire [41:0] fit_adjust_xy;
  wire [17:0] fit_adjust_slope;
  wire [11:0] fit_adjust_reach;
  wire [15:0] fit_adjust_move;
  wire        fit_adjust_large;

  // During accumulation the oscillator takes the fit's slope each time the fit count reaches a step count,
  // so the lock's error does not turn the whole preamble CIR.
  wire step_count = (fit_count == 9'd8) || (fit_count == 9'd16) || (fit_count == 9'd32) || (fit_count == 9'd64)
                  || (fit_count == 9'd128);
  assign step_due = accumulating && step_count && (stepped_count != fit_count);
  // the oscillator takes the new frequency 13 cycles after the cycle in which the solve reads this count
  wire [13:0] step_samples = {3'd0, fit_age, 3'd0} + 14'd104 + {5'd0, half_symbol} + {4'd0, ZK_LATENCY};
  wire [11:0] extrap_index = {4'd0, sfd_index} + {8'd0, lead};

  // cycles since the newest z_k that the sequencer took arrived
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_age <= 8'd0;
    end else if (zk_take) begin
      fit_age <= (zk_age == 8'hFF) ? zk_age : zk_age + 8'd1;
    end else if (fit_age != 8'hFF) begin
      fit_age <= fit_age + 8'd1;
    end
  end

  // least-squares fit of phase against symbol index
  npl_trk_fit u_fit (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .restart     (restart),
      .add_go      (add_go),
      .solve_go    (fit_solve_go),
      .adjust_go   (fit_adjust_go),
      .adjust_y    (fit_adjust_y),
      .adjust_xy   (fit_adjust_xy),
      .adjust_slope(fit_adjust_slope),
      .adjust_reach(fit_adjust_reach),
      .adjust_move (fit_adjust_move),
      .adjust_large(fit_adjust_large),
      .angle       (angle),
      .index       (index),
      .mul_p       (mul_p),
      .mul_a       (fit_mul_a),
      .mul_b       (fit_mul_b),
      .owns        (fit_owns),
      .done        (fit_done),
      .count       (fit_count),
      .sum_x       (fit_sum_x),
      .sum_xx      (fit_sum_xx),
      .slope       (fit_slope)
  );

  // solution of the fit and the oscillator corrections that follow from it
  npl_trk_solve u_solve (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .restart     (restart),
      .go          (go),
      .final_fit   (final_fit),
      .fit_count   (fit_count),
      .fit_sum_x   (fit_sum_x),
      .fit_sum_xx  (fit_sum_xx),
      .fit_done    (fit_done),
      .fit_slope   (fit_slope),
      .newest_index(index),
      .extrap_index(extrap_index),
      .step_samples(step_samples),
      .half_symbol (half_symbol),
      .recip_mant  (recip_mant),
      .recip_shift (recip_shift),
      .spread_log2 (spread_log2),
      .mul_p       (mul_p),
      .mul_a       (solve_mul_a),
      .mul_b       (solve_mul_b),
      .owns        (solve_owns),
      .recip_fit   (recip_fit),
      .solve_go    (fit_solve_go),
      .adjust_go   (fit_adjust_go),
      .adjust_y    (fit_adjust_y),
      .adjust_xy   (fit_adjust_xy),
      .adjust_slope(fit_adjust_slope),
      .adjust_reach(fit_adjust_reach),
      .adjust_move (fit_adjust_move),
      .adjust_large(fit_adjust_large),
      .done        (done),
      .freq_step   (freq_step),
      .phase_step  (phase_step),
      .slope_report(slope_report)
  );

endmodule
