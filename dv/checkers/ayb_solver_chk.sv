module ayb_solver_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       reg_abort,
    input logic       cov_win_ready,
    input logic       sol_cov_rd_en,
    input logic       sol_cov_release,
    input logic [1:0] wb_sol_hold,
    input logic       sol_wb_we,
    input logic       sol_wb_beam,
    input logic [1:0] sol_wb_done,
    input logic       sol_busy
);

  // BANK OWNERSHIP
  a_no_write_to_held_beam :
  assert property (@(posedge clk) disable iff (!rst_n) sol_wb_we |-> !wb_sol_hold[sol_wb_beam]);

  a_done_one_beam :
  assert property (@(posedge clk) disable iff (!rst_n) sol_wb_done != 2'b11);

  // READ-OUT HAND-OVER
  a_read_while_ready :
  assert property (@(posedge clk) disable iff (!rst_n) sol_cov_rd_en |-> cov_win_ready);

  a_release_while_ready :
  assert property (@(posedge clk) disable iff (!rst_n) sol_cov_release |-> cov_win_ready);

  a_no_read_after_release :
  assert property (@(posedge clk) disable iff (!rst_n) sol_cov_release |=> !sol_cov_rd_en);

  // ABORT
  a_abort_stops_writes :
  assert property (@(posedge clk) disable iff (!rst_n) reg_abort |=> !sol_wb_we);

  a_abort_clears_busy :
  assert property (@(posedge clk) disable iff (!rst_n) reg_abort |=> !sol_busy);

endmodule

module ayb_solver_lane_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] lane_bank_re,
    input logic [1:0] lane_bank_we_res,
    input logic [1:0] lane_bank_we_load,
    input logic [7:0] op_ram_addr,
    input logic [7:0] lane_done_addr,
    input logic       op_rhs_rd,
    input logic [5:0] op_rhs_addr,
    input logic       rhs_we_res,
    input logic       load_rhs_we
);

  // REGISTER-FILE USE
  // One write per bank and cycle, and no read of the word written in that cycle,
  // because the macro would return the old word.
  a_bank_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_bank_we_res & lane_bank_we_load) == 2'b00);

  a_rhs_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(rhs_we_res && load_rhs_we));

  a_bank_no_read_of_written_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      |(lane_bank_re & lane_bank_we_res) |-> (op_ram_addr != lane_done_addr));

  a_rhs_no_read_of_written_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_rhs_rd && rhs_we_res) |-> (op_rhs_addr != lane_done_addr[5:0]));

endmodule

bind ayb_solver ayb_solver_chk u_solver_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .reg_abort      (reg_abort),
    .cov_win_ready  (cov_win_ready),
    .sol_cov_rd_en  (sol_cov_rd_en),
    .sol_cov_release(sol_cov_release),
    .wb_sol_hold    (wb_sol_hold),
    .sol_wb_we      (sol_wb_we),
    .sol_wb_beam    (sol_wb_beam),
    .sol_wb_done    (sol_wb_done),
    .sol_busy       (sol_busy)
);

bind ayb_solver_lane ayb_solver_lane_chk u_lane_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .lane_bank_re     (lane_bank_re),
    .lane_bank_we_res (lane_bank_we_res),
    .lane_bank_we_load(lane_bank_we_load),
    .op_ram_addr      (op_ram_addr),
    .lane_done_addr   (lane_done_addr),
    .op_rhs_rd        (op_rhs_rd),
    .op_rhs_addr      (op_rhs_addr),
    .rhs_we_res       (rhs_we_res),
    .load_rhs_we      (load_rhs_we)
);
