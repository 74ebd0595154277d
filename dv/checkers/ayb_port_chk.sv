// Port rules of ayb_top: APB4 handshake, reset, constant latency and output framing.
module ayb_port_chk (
    input wire        clk,
    input wire        rst_n,
    input wire [15:0] elem_valid,
    input wire        beam0_tvalid,
    input wire [63:0] beam0_tdata,
    input wire [ 3:0] beam0_tuser,
    input wire        beam1_tvalid,
    input wire [63:0] beam1_tdata,
    input wire [ 3:0] beam1_tuser,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [15:0] paddr,
    input wire [31:0] pwdata,
    input wire [ 3:0] pstrb,
    input wire [ 2:0] pprot,
    input wire [31:0] prdata,
    input wire        pready,
    input wire        pslverr,
    input wire        irq
);

  `include "ayb_params.vh"
  `include "ayb_regmap.vh"

  localparam int CHK_MAX_WAIT = 511;  // a CFG_C read behind the clear and a commit copy

  // START OF CHECKING
  // Outputs hold random values until the first edge with reset low.
  logic chk_started;
  initial chk_started = 1'b0;
  always @(posedge clk) if (!rst_n) chk_started <= 1'b1;

  // RESET RELEASE
  // Same two-flop release as the block: active from the cycle after E2.
  logic [1:0] chk_release_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_release_q <= 2'b00;
    else chk_release_q <= {chk_release_q[0], 1'b1};
  end
  wire chk_active = chk_release_q[1] && rst_n;

  // The APB port opens one cycle after the release, so no access can complete
  // before the third cycle out of reset.
  logic [1:0] chk_port_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_port_q <= 2'b00;
    else chk_port_q <= {chk_port_q[0], chk_active};
  end

  // APB COMPLETIONS
  wire chk_done = psel && penable && pready;
  wire chk_write_ok = chk_done && pwrite && !pslverr && pprot[0];

  logic [9:0] chk_wait_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_wait_q <= '0;
    else if (psel && penable && !pready) chk_wait_q <= chk_wait_q + 10'd1;
    else chk_wait_q <= '0;
  end

  // An access is taken in the cycle before it completes, or two before for a
  // read of unit data. Writes are always taken in the cycle before.
  logic chk_beat_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_beat_q <= 1'b0;
    else chk_beat_q <= chk_beat;
  end

  // PER BEAM PORT VIEW
  logic [15:0] chk_beam_base[2];
  assign chk_beam_base[0] = AYB_REG_BEAM_BASE;
  assign chk_beam_base[1] = 2 * AYB_REG_BEAM_BASE;

  wire        chk_tvalid[2];
  wire [63:0] chk_tdata [2];
  wire [ 3:0] chk_tuser [2];
  assign chk_tvalid[0] = beam0_tvalid;
  assign chk_tvalid[1] = beam1_tvalid;
  assign chk_tdata[0]  = beam0_tdata;
  assign chk_tdata[1]  = beam1_tdata;
  assign chk_tuser[0]  = beam0_tuser;
  assign chk_tuser[1]  = beam1_tuser;

  wire chk_beat = chk_active && (elem_valid == 16'hFFFF);

  for (genvar b = 0; b < 2; b++) begin : g_beam
    wire ctrl_write = chk_write_ok && pstrb[0]
                      && paddr[15:2] == chk_beam_base[b][15:2] + AYB_BEAM_CTRL[15:2];
    wire arm_write = chk_write_ok && pstrb == 4'hF
                     && paddr[15:2] == chk_beam_base[b][15:2] + AYB_BEAM_ARM_LO[15:2];

    // enable applies to the beat on the ports in the cycle the write is taken,
    // so each beat is entered one cycle late, once its enable is known
    logic enable_q;
    logic adaptive_seen_q;
    wire enable_now = ctrl_write ? pwdata[AYB_BEAM_ENABLE_BIT] : enable_q;
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        enable_q <= 1'b0;
        adaptive_seen_q <= 1'b0;
      end else begin
        enable_q <= enable_now;
        if (ctrl_write && pwdata[AYB_BEAM_ADAPTIVE_BIT]) adaptive_seen_q <= 1'b1;
      end
    end

    // expected output valid and hidden beats, one bit per clock of latency
    logic [AYB_LATENCY-1:0] expect_q;
    logic [AYB_LATENCY-1:0] hidden_q;  // valid beats while disabled
    logic [AYB_LATENCY-1:0] arm_q;
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        expect_q <= '0;
        hidden_q <= '0;
        arm_q <= '0;
      end else if (!chk_active) begin
        expect_q <= '0;
        hidden_q <= '0;
        arm_q <= '0;
      end else begin
        expect_q <= {expect_q[AYB_LATENCY-2:0], chk_beat_q && enable_now};
        hidden_q <= {hidden_q[AYB_LATENCY-2:0], chk_beat_q && !enable_now};
        arm_q <= {arm_q[AYB_LATENCY-2:0], arm_write};
      end
    end

    // BANK BITS
    // Every swap needs an arm of its own, but swaps on hidden beats are not
    // seen, so an arm is used up for each change shown and any count above one
    // is dropped at a shown beat. One is the most that can still be pending
    // then, because a new arm replaces a pending one. After hidden beats the
    // bank bit may also change before lane 0 and again at lane 1.
    logic last_bank_q;
    logic hidden_seen_q;
    logic [3:0] arms_q;
    wire [3:0] arms_now = arms_q + {3'b000, arm_q[AYB_LATENCY-2]};
    wire bank0 = chk_tuser[b][1];
    wire bank1 = chk_tuser[b][3];
    wire [1:0] changes = {1'b0, bank0 != last_bank_q} + {1'b0, bank1 != bank0};
    wire arm_left = arms_now > {2'b00, changes};
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_bank_q <= 1'b0;
        hidden_seen_q <= 1'b0;
        arms_q <= '0;
      end else if (chk_tvalid[b]) begin
        last_bank_q <= bank1;
        hidden_seen_q <= 1'b0;
        arms_q <= {3'b000, arm_left};
      end else begin
        if (hidden_q[AYB_LATENCY-2]) hidden_seen_q <= 1'b1;
        if (arms_now != 4'hF) arms_q <= arms_now;
      end
    end

    a_latency :
    assert property (@(posedge clk) disable iff (!chk_started) chk_tvalid[b] == expect_q[AYB_LATENCY-2])
    else
      $error(
          "beam %0d: tvalid %0d, expected %0d from the beat %0d clocks earlier",
          b,
          chk_tvalid[b],
          expect_q[AYB_LATENCY-2],
          AYB_LATENCY
      );

    a_zero_idle :
    assert property (@(posedge clk) disable iff (!chk_started)
      !chk_tvalid[b] |-> chk_tdata[b] == 64'h0 && chk_tuser[b] == 4'h0)
    else $error("beam %0d: tdata or tuser not zero while tvalid is low", b);

    a_bank_change :
    assert property (@(posedge clk) disable iff (!chk_started || adaptive_seen_q)
      chk_tvalid[b] && changes != 2'd0 |->
      (changes == 2'd1 || hidden_seen_q) && arms_now >= {2'b00, changes})
    else $error("beam %0d: bank bit changed without an arm of its own", b);
  end

  // APB4 HOST RULES
  a_setup_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("APB setup phase not followed by an access phase");

  a_enable_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("PENABLE without PSEL");

  // PWDATA carries nothing in a read and may change there
  wire [31:0] chk_wdata = pwrite ? pwdata : 32'h0;
  wire [55:0] chk_request = {paddr, pwrite, chk_wdata, pstrb, pprot};

  a_stable_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !pready |=> psel && penable && $stable(
      chk_request
  ))
  else $error("APB request changed during wait states");

  a_enable_drop :
  assert property (@(posedge clk) disable iff (!rst_n) chk_done |=> !penable)
  else $error("PENABLE still high after the completing cycle");

  a_read_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !pwrite |-> pstrb == 4'h0)
  else $error("PSTRB not zero in a read");

  // SLAVE AND RESET RULES
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (!chk_started)
    !chk_active |-> !pready && !irq && !beam0_tvalid && !beam1_tvalid)
  else $error("PREADY, irq or tvalid high while the block is in reset");

  a_no_ready_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> !pready)
  else $error("PREADY high in the first access cycle");

  a_port_opens_late :
  assert property (@(posedge clk) disable iff (!chk_started) chk_active && !chk_port_q[1] |-> !pready)
  else $error("PREADY high in the first or second cycle out of reset");

  a_response_quiet :
  assert property (@(posedge clk) disable iff (!chk_started) !pready |-> !pslverr && prdata == '0)
  else $error("PSLVERR or PRDATA not zero outside a completing cycle");

  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) chk_wait_q <= 10'(CHK_MAX_WAIT))
  else $error("APB access waited more than %0d cycles", CHK_MAX_WAIT);

endmodule

bind ayb_top ayb_port_chk u_port_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .elem_valid  (elem_valid),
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
