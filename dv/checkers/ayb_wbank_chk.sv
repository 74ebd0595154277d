module ayb_wbank_chk (
    input logic          clk,
    input logic          rst_n,
    input logic          ing_beat_valid_s1,
    input logic          reg_wb_sel,
    input logic          reg_wb_write,
    input logic [  47:0] wb_count,
    input logic [   3:0] wb_tag_s2,
    input logic [   3:0] wb_tag_s3,
    input logic [   3:0] wb_tag_s4,
    input logic [   3:0] wb_tag_s5,
    input logic [ 255:0] wb_ttd,
    input logic [8191:0] wb_weights,
    input logic [  47:0] wb_scale,
    input logic [   1:0] wb_live,
    input logic [   1:0] wb_swap_evt,
    input logic [   1:0] wb_late_evt,
    input logic [   1:0] wb_discard_evt,
    input logic [   1:0] wb_arm_cancel_evt
);

  // TAGS IN STAGES 6 TO 8
  logic [3:0] chk_tag_s6;
  logic [3:0] chk_tag_s7;
  logic [3:0] chk_tag_s8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_tag_s6 <= '0;
      chk_tag_s7 <= '0;
      chk_tag_s8 <= '0;
    end else begin
      chk_tag_s6 <= wb_tag_s5;
      chk_tag_s7 <= chk_tag_s6;
      chk_tag_s8 <= chk_tag_s7;
    end
  end

  // SAMPLE COUNTER
  wire chk_host_write = reg_wb_sel && reg_wb_write;

  a_count_even :
  assert property (@(posedge clk) disable iff (!rst_n) !wb_count[0]);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_beat_valid_s1 && !chk_host_write |=> wb_count == $past(
      wb_count
  ) + 48'd2);

  a_count_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ing_beat_valid_s1 && !chk_host_write |=> wb_count == $past(
      wb_count
  ));

  // BANK REFERENCES
  // The previous cycle is kept in flops and no property sits in a generate
  // loop, because Verilator evaluated $past and |=> wrongly inside them.
  logic [   3:0] chk_referenced;
  logic [   3:0] chk_referenced_q;
  logic [   1:0] chk_live_q;
  logic [2123:0] chk_bank         [4];
  logic [2123:0] chk_bank_q       [4];
  logic [   3:0] chk_changed;

  function automatic logic [13:0] chk_tags(int beam);
    return {
      wb_tag_s2[2*beam+:2],
      wb_tag_s3[2*beam+:2],
      wb_tag_s4[2*beam+:2],
      wb_tag_s5[2*beam+:2],
      chk_tag_s6[2*beam+:2],
      chk_tag_s7[2*beam+:2],
      chk_tag_s8[2*beam+:2]
    };
  endfunction

  always_comb begin
    for (int slot = 0; slot < 4; slot++) begin
      // bank 1 is referenced by any set tag bit, bank 0 by any clear one
      chk_referenced[slot] = slot[0] ? |chk_tags(slot / 2) : !(&chk_tags(slot / 2));
      chk_bank[slot] = {wb_weights[2048*slot+:2048], wb_scale[12*slot+:12], wb_ttd[64*slot+:64]};
      chk_changed[slot] = chk_bank[slot] != chk_bank_q[slot];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_referenced_q <= '0;
      chk_live_q <= '0;
      for (int slot = 0; slot < 4; slot++) chk_bank_q[slot] <= '0;
    end else begin
      chk_referenced_q <= chk_referenced;
      chk_live_q <= wb_live;
      for (int slot = 0; slot < 4; slot++) chk_bank_q[slot] <= chk_bank[slot];
    end
  end

  // A write in a cycle shows as a change in the next one.
  a_no_write_referenced :
  assert property (@(posedge clk) disable iff (!rst_n) (chk_changed & chk_referenced_q) == '0);

  a_live_never_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_changed & {chk_live_q[1], !chk_live_q[1], chk_live_q[0], !chk_live_q[0]}) == '0);

  // SWAPS AND EVENTS
  // Both beams are checked as vectors
  logic [1:0] chk_discard_q;
  logic [1:0] chk_cancel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_discard_q <= '0;
      chk_cancel_q  <= '0;
    end else begin
      chk_discard_q <= wb_discard_evt;
      chk_cancel_q  <= wb_arm_cancel_evt;
    end
  end

  wire [1:0] chk_tag_lane0 = {wb_tag_s2[2], wb_tag_s2[0]};
  wire [1:0] chk_tag_lane1 = {wb_tag_s2[3], wb_tag_s2[1]};

  a_live_flip :
  assert property (@(posedge clk) disable iff (!rst_n) wb_swap_evt == (wb_live ^ chk_live_q));

  a_tag_lane1 :
  assert property (@(posedge clk) disable iff (!rst_n) chk_tag_lane1 == wb_live);

  a_tag_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((chk_tag_lane0 ^ wb_live) & ~wb_swap_evt) == 2'b00);

  a_late_with_swap :
  assert property (@(posedge clk) disable iff (!rst_n) (wb_late_evt & ~wb_swap_evt) == 2'b00);

  a_discard_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) (wb_discard_evt & chk_discard_q) == 2'b00);

  a_cancel_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) (wb_arm_cancel_evt & chk_cancel_q) == 2'b00);

endmodule

bind ayb_wbank ayb_wbank_chk u_wbank_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .ing_beat_valid_s1(ing_beat_valid_s1),
    .reg_wb_sel       (reg_wb_sel),
    .reg_wb_write     (reg_wb_write),
    .wb_count         (wb_count),
    .wb_tag_s2        (wb_tag_s2),
    .wb_tag_s3        (wb_tag_s3),
    .wb_tag_s4        (wb_tag_s4),
    .wb_tag_s5        (wb_tag_s5),
    .wb_ttd           (wb_ttd),
    .wb_weights       (wb_weights),
    .wb_scale         (wb_scale),
    .wb_live          (wb_live),
    .wb_swap_evt      (wb_swap_evt),
    .wb_late_evt      (wb_late_evt),
    .wb_discard_evt   (wb_discard_evt),
    .wb_arm_cancel_evt(wb_arm_cancel_evt)
);
