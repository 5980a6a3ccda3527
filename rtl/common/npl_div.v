module npl_div #(
    parameter NUM_W = 68,
    parameter DEN_W = 34,
    parameter QUO_W = 31
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             div_start,
    input  wire             div_abort,
    input  wire [NUM_W-1:0] div_num,
    input  wire [DEN_W-1:0] div_den,
    output wire             div_busy,
    output reg              div_done,
    output reg              div_over,
    output reg  [QUO_W-1:0] div_quo
);

  localparam HEAD_W = NUM_W - QUO_W;
  localparam REM_W = DEN_W + 2;
  localparam SPLIT_W = REM_W / 2;
  localparam UPPER_W = REM_W - SPLIT_W;
  localparam COUNT_W = $clog2(QUO_W + 1);
  localparam [COUNT_W-1:0] STEP_LAST = QUO_W;

  // the head is the part of the numerator above the quotient bits
  wire [HEAD_W-1:0] head = div_num[NUM_W-1-:HEAD_W];

  reg run_q;
  reg [COUNT_W-1:0] step_q;
  reg head_over_q;
  reg [REM_W-1:0] remainder_q;
  reg [QUO_W:0] tail_q;
  reg [REM_W-1:0] den_q;
  reg [REM_W-1:0] den_neg_q;

  // non-restoring step, the upper half formed for either carry of the lower
  wire [REM_W-1:0] shifted = {remainder_q[REM_W-2:0], tail_q[QUO_W]};
  wire [REM_W-1:0] addend = remainder_q[REM_W-1] ? den_q : den_neg_q;
  wire [SPLIT_W:0] step_lo = {1'b0, shifted[SPLIT_W-1:0]} + {1'b0, addend[SPLIT_W-1:0]};
  wire [UPPER_W-1:0] step_hi = shifted[REM_W-1:SPLIT_W] + addend[REM_W-1:SPLIT_W];
  wire [UPPER_W-1:0] step_hi_carry = shifted[REM_W-1:SPLIT_W] + addend[REM_W-1:SPLIT_W] +
      {{(UPPER_W - 1) {1'b0}}, 1'b1};
  wire [REM_W-1:0] remainder_next = {step_lo[SPLIT_W] ? step_hi_carry : step_hi, step_lo[SPLIT_W-1:0]};
  wire bit_next = ~remainder_next[REM_W-1];

  assign div_busy = run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      step_q <= {COUNT_W{1'b0}};
      head_over_q <= 1'b0;
      remainder_q <= {REM_W{1'b0}};
      tail_q <= {(QUO_W + 1) {1'b0}};
      den_q <= {REM_W{1'b0}};
      den_neg_q <= {REM_W{1'b0}};
      div_done <= 1'b0;
      div_over <= 1'b0;
      div_quo <= {QUO_W{1'b0}};
    end else if (div_abort) begin
      run_q <= 1'b0;
      div_done <= 1'b0;
    end else begin
      div_done <= 1'b0;

      // A head of 2^(DEN_W + 1) or more lies above every denominator. The rest of the
      // head starts as the remainder with its bit 0 still to shift in, so the first step
      // is the compare of the head with the denominator.
      if (div_start && !run_q) begin
        run_q <= 1'b1;
        step_q <= {COUNT_W{1'b0}};
        head_over_q <= |head[HEAD_W-1:REM_W-1];
        remainder_q <= {1'b0, head[REM_W-1:1]};
        tail_q <= {head[0], div_num[QUO_W-1:0]};
        den_q <= {2'b00, div_den};
        den_neg_q <= {REM_W{1'b0}} - {2'b00, div_den};
        div_quo <= {QUO_W{1'b0}};
      end

      if (run_q) begin
        remainder_q <= remainder_next;
        tail_q <= {tail_q[QUO_W-1:0], 1'b0};
        div_quo <= {div_quo[QUO_W-2:0], bit_next};
        step_q <= step_q + {{(COUNT_W - 1) {1'b0}}, 1'b1};
        if (step_q == {COUNT_W{1'b0}}) begin
          div_over <= head_over_q | bit_next;
        end
        if (step_q == STEP_LAST) begin
          run_q <= 1'b0;
          div_done <= 1'b1;
        end
      end
    end
  end

endmodule
