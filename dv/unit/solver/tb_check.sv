module tb_check;

  localparam int DRAIN = 40;  // clocks from the last term to a final result

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.389 clk = ~clk;

  logic         check_flush = 1'b0;
  logic         check_clear = 1'b0;
  logic         check_valid = 1'b0;
  logic         check_beam = 1'b0;
  logic [  1:0] check_col = '0;
  logic [  5:0] check_row = '0;
  logic [ 31:0] check_c = '0;
  logic [ 31:0] check_w = '0;
  logic [  5:0] cfg_k = '0;
  logic [255:0] cfg_f = '0;
  logic [ 11:0] check_exp = '0;
  wire  [  1:0] check_fault;

  ayb_solver_check dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .check_flush(check_flush),
      .check_clear(check_clear),
      .check_valid(check_valid),
      .check_beam (check_beam),
      .check_col  (check_col),
      .check_row  (check_row),
      .check_c    (check_c),
      .check_w    (check_w),
      .cfg_k      (cfg_k),
      .cfg_f      (cfg_f),
      .check_exp  (check_exp),
      .check_fault(check_fault)
  );

  // PASS OF ONE BEAM
  // Terms arrive one per clock in column order, as the write unit sends them.
  // A flush in place of term flush_at (0 for none) ends the pass there, as an
  // abort ends the write unit's pass.
  task automatic run_pass(input int fd, input int beam, input int flush_at);
    int code;
    logic [31:0] c_word;
    logic [31:0] w_word;
    bit flushed;
    flushed = 1'b0;
    for (int term = 0; term < 256; term++) begin
      code = $fscanf(fd, "%h %h", c_word, w_word);
      if (code != 2) $fatal(1, "short vector file");
      if (flush_at > 0 && term == flush_at) flushed = 1'b1;
      if (flushed && term > flush_at) continue;
      @(negedge clk);
      check_valid = !flushed;
      check_flush = flushed;
      check_beam  = beam[0];
      check_col   = term[7:6];
      check_row   = term[5:0];
      check_c     = c_word;
      check_w     = w_word;
    end
    @(negedge clk);
    check_valid = 1'b0;
    check_flush = 1'b0;
  endtask

  // SCRIPT
  // Each test gives K, E and f of both beams and the terms of beam 0 and then
  // beam 1, back to back after one clear, and reads both fault bits at the end.
  initial begin
    string vec_name;
    string out_name;
    int fd;
    int out_fd;
    int code;
    int tests;
    int k_of[2];
    int exp_of[2];
    int flush_at;
    logic [31:0] f_word;
    if (!$value$plusargs("vectors=%s", vec_name)) $fatal(1, "no +vectors");
    if (!$value$plusargs("out=%s", out_name)) $fatal(1, "no +out");
    fd = $fopen(vec_name, "r");
    out_fd = $fopen(out_name, "w");
    if (fd == 0 || out_fd == 0) $fatal(1, "cannot open files");
    code = $fscanf(fd, "%d", tests);
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int test = 0; test < tests; test++) begin
      code = $fscanf(fd, "%d %d %d %d %d", k_of[0], exp_of[0], k_of[1], exp_of[1], flush_at);
      if (code != 5) $fatal(1, "bad test header %0d", test);
      for (int word = 0; word < 8; word++) begin
        code = $fscanf(fd, "%h", f_word);
        cfg_f[32*word+:32] = f_word;
      end
      cfg_k = {k_of[1][2:0], k_of[0][2:0]};
      check_exp = {exp_of[1][5:0], exp_of[0][5:0]};
      @(negedge clk);
      check_clear = 1'b1;
      @(negedge clk);
      check_clear = 1'b0;
      run_pass(fd, 0, flush_at);
      run_pass(fd, 1, 0);
      repeat (DRAIN) @(posedge clk);
      $fdisplay(out_fd, "result %0d %0d %0d", test, check_fault[0], check_fault[1]);
    end
    $fclose(out_fd);
    $finish;
  end

endmodule
