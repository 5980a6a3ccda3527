`timescale 1ns / 100fs

module npl_gl_tb #(
    parameter ADC_WIDTH = 6
);

  localparam HALF_PERIOD_NS = 8.0128;
  localparam RESET_CYCLES = 4;
  localparam PREADY_CYCLES = 64;
  localparam SYSTIME_W = 40;
  localparam TICKS_PER_CYCLE = 1024;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #(HALF_PERIOD_NS) clk = ~clk;

  reg         psel = 1'b0;
  reg         penable = 1'b0;
  reg         pwrite = 1'b0;
  reg  [15:0] paddr = 16'h0000;
  reg  [31:0] pwdata = 32'h0000_0000;

  wire        rx_en;
  wire [5:0]  rx_gain;
  wire [15:0] tx_chip;
  wire        tx_active;
  wire [7:0]  xtal_trim;
  wire [31:0] prdata;
  wire        pready;
  wire        pslverr;
  wire        irq;

  npl_top u_top (
      .clk      (clk),
      .rst_n    (rst_n),
      .adc_i    ({ADC_WIDTH * 8{1'b0}}),
      .adc_q    ({ADC_WIDTH * 8{1'b0}}),
      .rx_en    (rx_en),
      .rx_gain  (rx_gain),
      .tx_chip  (tx_chip),
      .tx_active(tx_active),
      .xtal_trim(xtal_trim),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .irq      (irq)
  );

  // The netlist has no net for the system time, so the bench keeps its own copy. It clears
  // while rst_n is low and counts from the second edge after the release, as the reset
  // synchronizer lets the block go.
  reg [1:0] release_n;
  reg [SYSTIME_W-1:0] systime;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_n <= 2'b00;
    else release_n <= {release_n[0], 1'b1};
  end

  always @(posedge clk or negedge release_n[1]) begin
    if (!release_n[1]) systime <= {SYSTIME_W{1'b0}};
    else systime <= systime + TICKS_PER_CYCLE;
  end

  // every cycle in which the block sends, sampled after the rising edge
  integer chips_file;
  integer reads_file;
  reg recording = 1'b0;

  always @(negedge clk) begin
    if (recording) begin
      if (^{tx_active, tx_chip} === 1'bx) begin
        $error("radio word unknown at system time %0d: active %b, chips %b", systime, tx_active, tx_chip);
        $finish;
      end
      if (tx_active || tx_chip != 16'h0000) $fdisplay(chips_file, "%h %h %h", systime, tx_active, tx_chip);
    end
  end

  // apb transfers
  task automatic transfer(input reg write, input [15:0] address, input [31:0] data, output reg [31:0] rdata);
    integer waited;
    begin
      @(posedge clk);
      psel <= 1'b1;
      penable <= 1'b0;
      pwrite <= write;
      paddr <= address;
      pwdata <= write ? data : 32'h0000_0000;
      @(posedge clk);
      penable <= 1'b1;
      @(negedge clk);
      waited = 0;
      while (pready !== 1'b1) begin
        if (waited == PREADY_CYCLES) begin
          $error("no pready within %0d cycles at 0x%04h", PREADY_CYCLES, address);
          $finish;
        end
        @(negedge clk);
        waited = waited + 1;
      end
      rdata = prdata;
      if (pslverr !== 1'b0) begin
        $error("%s 0x%04h: pslverr %b", write ? "write" : "read", address, pslverr);
        $finish;
      end
      if (!write && ^prdata === 1'bx) begin
        $error("read 0x%04h: prdata %b unknown", address, prdata);
        $finish;
      end
      @(posedge clk);
      psel <= 1'b0;
      penable <= 1'b0;
      pwrite <= 1'b0;
      paddr <= 16'h0000;
      pwdata <= 32'h0000_0000;
    end
  endtask

  task automatic read_logged(input [15:0] address, output reg [31:0] rdata);
    begin
      transfer(1'b0, address, 32'h0000_0000, rdata);
      $fdisplay(reads_file, "%h %h", address, rdata);
      $fflush(reads_file);
    end
  endtask

  function automatic [31:0] field(input [31:0] word, input integer lsb, input integer width);
    field = (word >> lsb) & ((32'd1 << width) - 1);
  endfunction

  // Each line of commands.txt is "op address data lsb width value tries gap", with unused
  // fields zero. A poll reads address up to tries times, gap cycles apart, until the field
  // equals value (poll_eq) or reaches it (poll_ge), and stops early on any bit of the mask
  // data. A drain reads the level at address and then as many words from address data.
  string op;
  reg [15:0] address;
  reg [31:0] data;
  reg [31:0] rdata;
  integer lsb, width, value, tries, gap, count, n, met, commands;

  initial begin
    commands = $fopen("commands.txt", "r");
    reads_file = $fopen("reads.txt", "w");
    chips_file = $fopen("chips.txt", "w");
    if (commands == 0) begin
      $error("commands.txt missing");
      $finish;
    end

    repeat (RESET_CYCLES) @(posedge clk);
    #(HALF_PERIOD_NS / 2) rst_n = 1'b1;
    repeat (2) @(posedge clk);
    recording = 1'b1;

    while ($fscanf(commands, "%s %h %h %d %d %d %d %d\n", op, address, data, lsb, width, value, tries, gap) == 8) begin
      if (op == "write") begin
        transfer(1'b1, address, data, rdata);
      end else if (op == "read") begin
        read_logged(address, rdata);
      end else if (op == "poll_eq" || op == "poll_ge") begin
        met = 0;
        for (n = 0; n < tries && !met; n = n + 1) begin
          if (n > 0) repeat (gap) @(posedge clk);
          read_logged(address, rdata);
          count = field(rdata, lsb, width);
          met = (rdata & data) != 0 || (op == "poll_eq" ? count == value : count >= value);
        end
        if (!met) begin
          $error("0x%04h: field [%0d +: %0d] at %0d, not %0d, after %0d reads", address, lsb, width, count, value,
                 tries);
          $finish;
        end
      end else if (op == "drain") begin
        read_logged(address, rdata);
        count = field(rdata, lsb, width);
        for (n = 0; n < count; n = n + 1) read_logged(data[15:0], rdata);
      end else begin
        $error("unknown command %s", op);
        $finish;
      end
    end

    $fclose(chips_file);
    $fclose(reads_file);
    $display("commands done");
    $finish;
  end

endmodule
