module ayb_ingest_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        ing_beat_valid_s1,
    input logic        ing_mismatch_s1,
    input logic [15:0] ing_sat_evt,
    input logic        ing_valid_s5
);

  // Clocks since reset, so that delayed properties never look into reset.
  logic [2:0] chk_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_age <= '0;
    else if (chk_age != '1) chk_age <= chk_age + 1'b1;
  end

  a_valid_or_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n) !(ing_beat_valid_s1 && ing_mismatch_s1));

  a_valid_s5_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_age >= 3'd4 |-> ing_valid_s5 == $past(ing_beat_valid_s1, 4));

  a_sat_on_valid_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_age >= 3'd3 && ing_sat_evt != '0 |-> $past(ing_beat_valid_s1, 3));

endmodule

module ayb_ingest_align_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       ing_valid_s4,
    input logic [4:0] ing_wr_ptr
);

  a_pointer_steps_on_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_wr_ptr == $past(ing_wr_ptr) + 5'($past(ing_valid_s4)));

endmodule

module ayb_presteer_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       ing_valid_s5,
    input logic [1:0] wb_bvalid_s5,
    input logic       pst_valid_s6,
    input logic [1:0] pst_bvalid_s6,
    input logic [3:0] pst_tag_s6,
    input logic [3:0] wb_tag_s5
);

  // The weight bank decides beam valids on the same beats as ingest.
  a_bvalid_needs_beat :
  assert property (@(posedge clk) disable iff (!rst_n) wb_bvalid_s5 != 2'b00 |-> ing_valid_s5);

  a_control_s6 :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> pst_valid_s6 == $past(ing_valid_s5) &&
      pst_bvalid_s6 == $past(wb_bvalid_s5) && pst_tag_s6 == $past(wb_tag_s5));

endmodule

module ayb_combiner_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] pst_bvalid_s6,
    input logic [ 3:0] pst_tag_s6,
    input logic        beam0_tvalid,
    input logic [63:0] beam0_tdata,
    input logic [ 3:0] beam0_tuser,
    input logic        beam1_tvalid,
    input logic [63:0] beam1_tdata,
    input logic [ 3:0] beam1_tuser,
    input logic [ 1:0] cmb_overflow_evt
);

  localparam int unsigned DEPTH = 12;  // s6 to s18

  // Valid and tags as they entered, one entry per clock of depth.
  logic [DEPTH-1:0][1:0] chk_bvalid_q;
  logic [DEPTH-1:0][3:0] chk_tag_q;
  logic [3:0] chk_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_bvalid_q <= '0;
      chk_tag_q <= '0;
      chk_age <= '0;
    end else begin
      chk_bvalid_q <= {chk_bvalid_q[DEPTH-2:0], pst_bvalid_s6};
      chk_tag_q <= {chk_tag_q[DEPTH-2:0], pst_tag_s6};
      if (chk_age != '1) chk_age <= chk_age + 1'b1;
    end
  end

  wire [1:0] chk_tvalid = {beam1_tvalid, beam0_tvalid};
  wire [1:0][3:0] chk_tuser = {beam1_tuser, beam0_tuser};
  wire chk_full = chk_age >= 4'(DEPTH);

  a_framing_zero_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !beam0_tvalid |-> beam0_tdata == '0 && beam0_tuser == '0);

  a_framing_zero_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !beam1_tvalid |-> beam1_tdata == '0 && beam1_tuser == '0);

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_full |-> chk_tvalid == chk_bvalid_q[DEPTH-1]);

  // The bank bit of every output sample is the tag it entered with.
  for (genvar b = 0; b < 2; b++) begin : g_beam
    a_tag_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_full && chk_tvalid[b] |->
        {chk_tuser[b][3], chk_tuser[b][1]} == chk_tag_q[DEPTH-1][2*b+:2]);

    a_overflow_matches_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmb_overflow_evt[b] == (chk_tvalid[b] && (chk_tuser[b][0] || chk_tuser[b][2])));
  end

endmodule

bind ayb_ingest ayb_ingest_chk u_ingest_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .ing_beat_valid_s1(ing_beat_valid_s1),
    .ing_mismatch_s1  (ing_mismatch_s1),
    .ing_sat_evt      (ing_sat_evt),
    .ing_valid_s5     (ing_valid_s5)
);

bind ayb_ingest_align ayb_ingest_align_chk u_align_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .ing_valid_s4(ing_valid_s4),
    .ing_wr_ptr  (ing_wr_ptr)
);

bind ayb_presteer ayb_presteer_chk u_presteer_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ing_valid_s5 (ing_valid_s5),
    .wb_bvalid_s5 (wb_bvalid_s5),
    .pst_valid_s6 (pst_valid_s6),
    .pst_bvalid_s6(pst_bvalid_s6),
    .pst_tag_s6   (pst_tag_s6),
    .wb_tag_s5    (wb_tag_s5)
);

bind ayb_combiner ayb_combiner_chk u_combiner_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .pst_bvalid_s6   (pst_bvalid_s6),
    .pst_tag_s6      (pst_tag_s6),
    .beam0_tvalid    (beam0_tvalid),
    .beam0_tdata     (beam0_tdata),
    .beam0_tuser     (beam0_tuser),
    .beam1_tvalid    (beam1_tvalid),
    .beam1_tdata     (beam1_tdata),
    .beam1_tuser     (beam1_tuser),
    .cmb_overflow_evt(cmb_overflow_evt)
);
