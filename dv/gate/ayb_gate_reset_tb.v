// Gate-level reset check: every control output known from the release of reset.
`timescale 1ns / 1ps
module ayb_gate_reset_tb;

  `include "ayb_regmap.vh"

  localparam real HALF_PERIOD = 1.389;
  localparam integer RESET_CYCLES = 6;
  localparam integer STREAM_CYCLES = 60;
  localparam integer APB_TIMEOUT = 20;

  reg           clk;
  reg           rst_n;
  reg  [  15:0] elem_valid;
  reg  [1023:0] elem_data;
  reg           psel;
  reg           penable;
  reg           pwrite;
  reg  [  15:0] paddr;
  reg  [  31:0] pwdata;
  reg  [   3:0] pstrb;
  reg  [   2:0] pprot;
  wire          beam0_tvalid;
  wire [  63:0] beam0_tdata;
  wire [   3:0] beam0_tuser;
  wire          beam1_tvalid;
  wire [  63:0] beam1_tdata;
  wire [   3:0] beam1_tuser;
  wire [  31:0] prdata;
  wire          pready;
  wire          pslverr;
  wire          irq;

  ayb_top u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .elem_valid  (elem_valid),
      .elem_data   (elem_data),
      .beam0_tvalid(beam0_tvalid),
      .beam0_tdata (beam0_tdata),
      .beam0_tuser (beam0_tuser),
      .beam1_tvalid(beam1_tvalid),
      .beam1_tdata (beam1_tdata),
      .beam1_tuser (beam1_tuser),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .irq         (irq)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // CONTROL OUTPUT CHECK
  // Sampled just before each rising edge, from the first edge after release.
  wire [11:0] control = {
    beam0_tvalid, beam0_tuser, beam1_tvalid, beam1_tuser, pready, pslverr, irq
  };
  reg checking;
  integer checked_cycles;
  integer unknown_cycles;

  initial begin
    checking = 1'b0;
    checked_cycles = 0;
    unknown_cycles = 0;
  end

  always @(negedge clk) begin
    if (checking) begin
      checked_cycles = checked_cycles + 1;
      if (^control === 1'bx) begin
        unknown_cycles = unknown_cycles + 1;
        if (unknown_cycles <= 10) begin
          $display("FAIL: cycle %0d after reset, control outputs %b", checked_cycles, control);
        end
      end
    end
  end

  // APB HOST
  integer apb_errors;

  task apb_access;
    input write;
    input [15:0] address;
    input [31:0] data;
    integer waited;
    begin
      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= write;
      paddr   <= address;
      pwdata  <= data;
      pstrb   <= 4'hf;
      @(posedge clk);
      penable <= 1'b1;
      @(posedge clk);
      waited = 0;
      while (pready !== 1'b1 && waited < APB_TIMEOUT) begin
        @(posedge clk);
        waited = waited + 1;
      end
      if (pready !== 1'b1) begin
        $display("FAIL: no PREADY on %s of 0x%04h", write ? "write" : "read", address);
        apb_errors = apb_errors + 1;
      end else if (pslverr !== 1'b0) begin
        $display("FAIL: PSLVERR on %s of 0x%04h", write ? "write" : "read", address);
        apb_errors = apb_errors + 1;
      end else if (!write && prdata !== data) begin
        $display("FAIL: read of 0x%04h gave %h, expected %h", address, prdata, data);
        apb_errors = apb_errors + 1;
      end
      psel    <= 1'b0;
      penable <= 1'b0;
    end
  endtask

  // STIMULUS
  integer n;
  integer valid_beats;

  initial begin
    rst_n       = 1'b0;
    elem_valid  = 16'h0000;
    elem_data   = {1024{1'b0}};
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    paddr       = 16'h0000;
    pwdata      = 32'h0000_0000;
    pstrb       = 4'h0;
    pprot       = 3'b001;  // privileged, as the register file requires
    apb_errors  = 0;
    valid_beats = 0;

    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    checking = 1'b1;

    // An access in the first cycle after release, then both beams enabled
    @(posedge clk);
    apb_access(1'b0, AYB_REG_ID, AYB_ID_VALUE);
    apb_access(1'b1, AYB_REG_BEAM_BASE + AYB_BEAM_CTRL, 32'h0000_0001);
    apb_access(1'b1, 2 * AYB_REG_BEAM_BASE + AYB_BEAM_CTRL, 32'h0000_0001);

    // Streaming beats with one gap
    for (n = 0; n < STREAM_CYCLES; n = n + 1) begin
      elem_valid <= (n == 7) ? 16'h0000 : 16'hffff;
      elem_data  <= {32{$random}};
      @(posedge clk);
      if (beam0_tvalid === 1'b1 && beam1_tvalid === 1'b1) begin
        valid_beats = valid_beats + 1;
      end
    end
    elem_valid <= 16'h0000;
    repeat (4) @(posedge clk);
    @(negedge clk);
    checking = 1'b0;

    if (unknown_cycles == 0 && apb_errors == 0 && valid_beats > 0) begin
      $display("PASS: %0d cycles checked, %0d valid output beats", checked_cycles, valid_beats);
    end else begin
      $display(
          "FAIL: %0d of %0d cycles with unknown control outputs, %0d APB errors, %0d valid beats",
          unknown_cycles, checked_cycles, apb_errors, valid_beats);
    end
    $finish;
  end

endmodule
