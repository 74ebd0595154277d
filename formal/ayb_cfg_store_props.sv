// Formal properties of the beam configuration store: commit, refusal and engine reads.
module ayb_cfg_store_props (
    input wire          clk,
    input wire          rst_n,
    input wire          reg_sol_sel,
    input wire          reg_sol_write,
    input wire [  15:0] reg_sol_addr,
    input wire [  31:0] reg_sol_wdata,
    input wire [   3:0] reg_sol_strb,
    input wire          cfg_reg_ready,
    input wire          cfg_reg_err,
    input wire          eng_idle,
    input wire          cfg_apply_req,
    input wire          cfg_apply_done,
    input wire          cfg_rd_en,
    input wire          cfg_rd_beam,
    input wire          cfg_rd_sel,
    input wire [   5:0] cfg_k,
    input wire [ 255:0] cfg_f,
    input wire [ 127:0] cfg_ttd,
    input wire [  11:0] cfg_shift,
    input wire [  11:0] cfg_qexp,
    input wire [   1:0] cfg_commit_busy,
    input wire [   1:0] cfg_commit_evt,
    input wire          init_active,
    input wire [   1:0] copy_busy,        // copy starting or running
    input wire [   1:0] copy_active,
    input wire [   1:0] take,
    input wire          apply_wait,
    input wire [ 413:0] pend_flops,       // beam b at 207 b: {f, ttd, shift, qexp, k}
    input wire [4095:0] pend_qw,
    input wire [4095:0] cmt_qw
);

  `include "ayb_params.vh"
  `include "ayb_regmap.vh"

  localparam integer FLOPS_W = 207;
  localparam integer QW_W = AYB_NUM_DOF * AYB_CPLX_W;

  // One quiescent word per beam stands for all of them: its index is free and
  // never changes.
  reg [AYB_DOF_W-1:0] f_word;

  always @(posedge clk) begin
    f_word <= f_word;
  end

  wire [AYB_CPLX_W-1:0] f_pend_qw0 = pend_qw[AYB_CPLX_W*f_word+:AYB_CPLX_W];
  wire [AYB_CPLX_W-1:0] f_pend_qw1 = pend_qw[QW_W+AYB_CPLX_W*f_word+:AYB_CPLX_W];
  wire [AYB_CPLX_W-1:0] f_cmt_qw0 = cmt_qw[AYB_CPLX_W*f_word+:AYB_CPLX_W];
  wire [AYB_CPLX_W-1:0] f_cmt_qw1 = cmt_qw[QW_W+AYB_CPLX_W*f_word+:AYB_CPLX_W];

  // RESET
  // Reset is asserted in the first cycle and free after that. A check over two
  // cycles also needs the earlier cycle out of reset (f_past).
  reg f_init = 1'b1;
  reg f_past = 1'b0;

  always @(posedge clk) begin
    f_init <= 1'b0;
    f_past <= rst_n;
  end

  always @(*) begin
    if (f_init) begin
      assume (!rst_n);
    end
  end

  // ENGINE CONTRACT
  // The engine reads the committed set only after the configuration point it
  // asked for has been granted, and never while it is idle. An idle engine
  // has dropped its request.
  reg f_asked;
  reg f_granted;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_asked   <= 1'b0;
      f_granted <= 1'b0;
    end else if (eng_idle) begin
      f_asked   <= 1'b0;
      f_granted <= 1'b0;
    end else if (cfg_apply_req) begin
      f_asked   <= 1'b1;
      f_granted <= 1'b0;
    end else if (cfg_apply_done && f_asked) begin
      f_asked   <= 1'b0;
      f_granted <= 1'b1;
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (!cfg_rd_en || (f_granted && !eng_idle));
    end
  end

`ifdef AYB_FORMAL_CLEAR
  // The clear after reset owns both constraint RAMs, so a read then returns stale data.
  always @(*) begin
    if (rst_n) begin
      assert (!(cfg_rd_en && !cfg_rd_sel && init_active));
      assert (!(f_granted && init_active));
    end
  end
`else
  // HOST DECODE
  wire f_beam0 = reg_sol_addr[15:12] == 4'd1 && !reg_sol_addr[11];
  wire f_beam1 = reg_sol_addr[15:12] == 4'd2 && !reg_sol_addr[11];
  wire [15:0] f_off = {5'd0, reg_sol_addr[10:2], 2'b00};
  wire f_pending_field = f_off == AYB_BEAM_CFG_K || f_off == AYB_BEAM_CFG_SCALE ||
      f_off == AYB_BEAM_CFG_TTD_LO || f_off == AYB_BEAM_CFG_TTD_HI ||
      (f_off >= AYB_BEAM_CFG_F && f_off < AYB_BEAM_CFG_F + 16'h0010) ||
      f_off >= AYB_BEAM_CFG_QW;
  wire f_write = reg_sol_sel && reg_sol_write && cfg_reg_ready && reg_sol_strb != 4'b0000;
  wire [1:0] f_beam = {f_beam1, f_beam0};
  wire [1:0] f_pending_write = {2{f_write && f_pending_field}} & f_beam;
  wire [1:0] f_commit_write = {2{f_write && f_off == AYB_BEAM_CFG_COMMIT && reg_sol_wdata[0]}} &
      f_beam;
  wire [1:0] f_commit_accept = f_commit_write & {2{!cfg_reg_err}};

  // COMMIT MODEL
  reg [1:0] f_outstanding;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_outstanding <= 2'b00;
    end else begin
      f_outstanding <= (f_outstanding & ~cfg_commit_evt) | f_commit_accept;
    end
  end

  // PENDING WRITES REFUSED WHILE A COMMIT WAITS
  always @(*) begin
    if (rst_n) begin
      assert (((f_pending_write | f_commit_write) & cfg_commit_busy & ~{2{cfg_reg_err}}) == 2'b00);
    end
  end

  always @(posedge clk) begin
    if (rst_n && f_past && $past(cfg_commit_busy[0])) begin
      assert (pend_flops[FLOPS_W-1:0] == $past(pend_flops[FLOPS_W-1:0]));
      assert (f_pend_qw0 == $past(f_pend_qw0));
    end
    if (rst_n && f_past && $past(cfg_commit_busy[1])) begin
      assert (pend_flops[2*FLOPS_W-1:FLOPS_W] == $past(pend_flops[2*FLOPS_W-1:FLOPS_W]));
      assert (f_pend_qw1 == $past(f_pend_qw1));
    end
  end

  // ONE EFFECT PER ACCEPTED COMMIT
  wire [FLOPS_W-1:0] f_cmt0 = {
    cfg_f[127:0], cfg_ttd[63:0], cfg_shift[5:0], cfg_qexp[5:0], cfg_k[2:0]
  };
  wire [FLOPS_W-1:0] f_cmt1 = {
    cfg_f[255:128], cfg_ttd[127:64], cfg_shift[11:6], cfg_qexp[11:6], cfg_k[5:3]
  };

  always @(posedge clk) begin
    if (rst_n) begin
      assert (cfg_commit_busy == (f_outstanding & ~cfg_commit_evt));
      assert ((cfg_commit_evt & ~f_outstanding) == 2'b00);
    end
    if (rst_n && f_past) begin
      assert (cfg_commit_evt[0] || {f_cmt0, f_cmt_qw0} == $past({f_cmt0, f_cmt_qw0}));
      assert (cfg_commit_evt[1] || {f_cmt1, f_cmt_qw1} == $past({f_cmt1, f_cmt_qw1}));
    end
  end

  // PENDING EQUALS COMMITTED AFTER A COMMIT
  always @(*) begin
    if (rst_n && cfg_commit_evt[0]) begin
      assert (f_cmt0 == pend_flops[FLOPS_W-1:0]);
      assert (f_cmt_qw0 == f_pend_qw0);
    end
    if (rst_n && cfg_commit_evt[1]) begin
      assert (f_cmt1 == pend_flops[2*FLOPS_W-1:FLOPS_W]);
      assert (f_cmt_qw1 == f_pend_qw1);
    end
  end

  // ENGINE READS
  wire [1:0] f_engine_read = {2{cfg_rd_en}} & {cfg_rd_beam, !cfg_rd_beam};

  always @(*) begin
    if (rst_n) begin
      assert ((f_engine_read & copy_busy) == 2'b00);
    end
  end

  // INDUCTION HELPERS
  always @(*) begin
    if (rst_n) begin
      assert (((copy_active | take) & ~cfg_commit_busy) == 2'b00);
      assert (!f_asked || apply_wait);
      assert (!f_asked || (copy_active & ~take) == 2'b00);
    end
    if (rst_n && f_granted) begin
      assert (copy_active == 2'b00);
      assert (take == 2'b00);
    end
  end
`endif

endmodule

bind ayb_cfg_store ayb_cfg_store_props u_formal_props (
    .clk(clk),
    .rst_n(rst_n),
    .reg_sol_sel(reg_sol_sel),
    .reg_sol_write(reg_sol_write),
    .reg_sol_addr(reg_sol_addr),
    .reg_sol_wdata(reg_sol_wdata),
    .reg_sol_strb(reg_sol_strb),
    .cfg_reg_ready(cfg_reg_ready),
    .cfg_reg_err(cfg_reg_err),
    .eng_idle(eng_idle),
    .cfg_apply_req(cfg_apply_req),
    .cfg_apply_done(cfg_apply_done),
    .cfg_rd_en(cfg_rd_en),
    .cfg_rd_beam(cfg_rd_beam),
    .cfg_rd_sel(cfg_rd_sel),
    .cfg_k(cfg_k),
    .cfg_f(cfg_f),
    .cfg_ttd(cfg_ttd),
    .cfg_shift(cfg_shift),
    .cfg_qexp(cfg_qexp),
    .cfg_commit_busy(cfg_commit_busy),
    .cfg_commit_evt(cfg_commit_evt),
    .init_active(init_active),
    .copy_busy({
      g_beam[1].copy_start || g_beam[1].copy_active_q,
      g_beam[0].copy_start || g_beam[0].copy_active_q
    }),
    .copy_active({g_beam[1].copy_active_q, g_beam[0].copy_active_q}),
    .take({g_beam[1].take_q, g_beam[0].take_q}),
    .apply_wait(apply_wait_q),
    .pend_flops({
      g_beam[1].pend_f_flat,
      g_beam[1].pend_ttd_q,
      g_beam[1].pend_shift_q,
      g_beam[1].pend_qexp_q,
      g_beam[1].pend_k_q,
      g_beam[0].pend_f_flat,
      g_beam[0].pend_ttd_q,
      g_beam[0].pend_shift_q,
      g_beam[0].pend_qexp_q,
      g_beam[0].pend_k_q
    }),
    .pend_qw({g_beam[1].pend_qw_flat, g_beam[0].pend_qw_flat}),
    .cmt_qw({g_beam[1].cmt_qw_flat, g_beam[0].cmt_qw_flat})
);

// Formal top: read data and the configuration fields that no property reads are left open.
module ayb_cfg_store_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        reg_sol_sel,
    input wire        reg_sol_write,
    input wire [15:0] reg_sol_addr,
    input wire [31:0] reg_sol_wdata,
    input wire [ 3:0] reg_sol_strb,
    input wire        eng_idle,
    input wire [ 3:0] cfg_point_age,
    input wire        cfg_apply_req,
    input wire        cfg_rd_en,
    input wire        cfg_rd_beam,
    input wire        cfg_rd_sel,
    input wire [ 7:0] cfg_rd_addr
);

  ayb_cfg_store u_cfg_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_sol_sel    (reg_sol_sel),
      .reg_sol_write  (reg_sol_write),
      .reg_sol_addr   (reg_sol_addr),
      .reg_sol_wdata  (reg_sol_wdata),
      .reg_sol_strb   (reg_sol_strb),
      .cfg_reg_ready  (),
      .cfg_reg_err    (),
      .cfg_reg_rdata  (),
      .eng_idle       (eng_idle),
      .cfg_point_age  (cfg_point_age),
      .cfg_apply_req  (cfg_apply_req),
      .cfg_apply_done (),
      .cfg_rd_en      (cfg_rd_en),
      .cfg_rd_beam    (cfg_rd_beam),
      .cfg_rd_sel     (cfg_rd_sel),
      .cfg_rd_addr    (cfg_rd_addr),
      .cfg_rd_valid   (),
      .cfg_rd_data    (),
      .cfg_k          (),
      .cfg_f          (),
      .cfg_ttd        (),
      .cfg_shift      (),
      .cfg_qexp       (),
      .cfg_ttd_equal  (),
      .cfg_commit_busy(),
      .cfg_commit_evt ()
  );

endmodule
