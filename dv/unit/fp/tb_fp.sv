module tb_fp;

  // Waiver: the shared headers hold constants for every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_params.vh"
  `include "ayb_fp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer MAX_VECTORS = 1 << 16;
  localparam integer DRAIN = 40;

  reg clk = 1'b0;
  always #1 clk = ~clk;

  // OPERANDS
  reg  [31:0] mul_a;
  reg  [31:0] mul_b;
  reg  [31:0] add_a;
  reg  [31:0] add_b;
  reg         add_sub;
  reg  [63:0] cms_acc;
  reg  [63:0] cms_x;
  reg  [63:0] cms_y;
  reg         cms_conj;
  reg  [31:0] rsq_a;
  reg  [55:0] cvt_value;
  reg  [ 7:0] cvt_scale;
  reg  [31:0] tof_a;
  reg  [ 7:0] tof_shift;

  wire [31:0] mul_p;
  wire [31:0] add_s;
  wire [63:0] cms_r;
  wire [31:0] rsq_r;
  wire [31:0] cvt_f;
  wire [15:0] tof_q;
  wire        tof_err;

  // UNITS UNDER TEST
  ayb_fp_mul u_mul (
      .clk(clk),
      .a  (mul_a),
      .b  (mul_b),
      .p  (mul_p)
  );

  ayb_fp_add u_add (
      .clk(clk),
      .a  (add_a),
      .b  (add_b),
      .sub(add_sub),
      .s  (add_s)
  );

  ayb_fp_cmsub u_cmsub (
      .clk   (clk),
      .acc   (cms_acc),
      .x     (cms_x),
      .y     (cms_y),
      .conj_y(cms_conj),
      .r     (cms_r)
  );

  ayb_fp_rsqrt u_rsqrt (
      .clk(clk),
      .a  (rsq_a),
      .r  (rsq_r)
  );

  ayb_fp_from_fixed u_from_fixed (
      .clk  (clk),
      .value(cvt_value),
      .scale(cvt_scale),
      .f    (cvt_f)
  );

  ayb_fp_to_fixed16 u_to_fixed16 (
      .clk      (clk),
      .a        (tof_a),
      .shift    (tof_shift),
      .q        (tof_q),
      .range_err(tof_err)
  );

  // VECTORS
  reg [31:0] vec_mul_a[0:MAX_VECTORS-1];
  reg [31:0] vec_mul_b[0:MAX_VECTORS-1];
  reg [31:0] vec_add_a[0:MAX_VECTORS-1];
  reg [31:0] vec_add_b[0:MAX_VECTORS-1];
  reg vec_add_sub[0:MAX_VECTORS-1];
  reg [63:0] vec_cms_acc[0:MAX_VECTORS-1];
  reg [63:0] vec_cms_x[0:MAX_VECTORS-1];
  reg [63:0] vec_cms_y[0:MAX_VECTORS-1];
  reg vec_cms_conj[0:MAX_VECTORS-1];
  reg [31:0] vec_rsq_a[0:MAX_VECTORS-1];
  reg [55:0] vec_cvt_value[0:MAX_VECTORS-1];
  reg [7:0] vec_cvt_scale[0:MAX_VECTORS-1];
  reg [31:0] vec_tof_a[0:MAX_VECTORS-1];
  reg [7:0] vec_tof_shift[0:MAX_VECTORS-1];

  // RESULTS
  reg [31:0] res_mul[0:MAX_VECTORS-1];
  reg [31:0] res_add[0:MAX_VECTORS-1];
  reg [63:0] res_cms[0:MAX_VECTORS-1];
  reg [31:0] res_rsq[0:MAX_VECTORS-1];
  reg [31:0] res_cvt[0:MAX_VECTORS-1];
  reg [16:0] res_tof[0:MAX_VECTORS-1];

  integer count;
  integer cycle;
  integer fd;
  integer i;
  reg [1023:0] in_path;
  reg [1023:0] out_path;

  task automatic apply(input integer n);
    if (n < count) begin
      mul_a = vec_mul_a[n];
      mul_b = vec_mul_b[n];
      add_a = vec_add_a[n];
      add_b = vec_add_b[n];
      add_sub = vec_add_sub[n];
      cms_acc = vec_cms_acc[n];
      cms_x = vec_cms_x[n];
      cms_y = vec_cms_y[n];
      cms_conj = vec_cms_conj[n];
      rsq_a = vec_rsq_a[n];
      cvt_value = vec_cvt_value[n];
      cvt_scale = vec_cvt_scale[n];
      tof_a = vec_tof_a[n];
      tof_shift = vec_tof_shift[n];
    end
  endtask

  // Result n leaves each unit exactly its latency after vector n went in, so a unit
  // with the wrong latency shows up as mismatches.
  task automatic capture();
    if (cycle - AYB_FP_MUL_LAT >= 0 && cycle - AYB_FP_MUL_LAT < count)
      res_mul[cycle-AYB_FP_MUL_LAT] = mul_p;
    if (cycle - AYB_FP_ADD_LAT >= 0 && cycle - AYB_FP_ADD_LAT < count)
      res_add[cycle-AYB_FP_ADD_LAT] = add_s;
    if (cycle - AYB_FP_CMSUB_LAT >= 0 && cycle - AYB_FP_CMSUB_LAT < count)
      res_cms[cycle-AYB_FP_CMSUB_LAT] = cms_r;
    if (cycle - AYB_FP_RSQRT_LAT >= 0 && cycle - AYB_FP_RSQRT_LAT < count)
      res_rsq[cycle-AYB_FP_RSQRT_LAT] = rsq_r;
    if (cycle - AYB_FP_CVT_LAT >= 0 && cycle - AYB_FP_CVT_LAT < count)
      res_cvt[cycle-AYB_FP_CVT_LAT] = cvt_f;
    if (cycle - AYB_FP_TOFIX_LAT >= 0 && cycle - AYB_FP_TOFIX_LAT < count)
      res_tof[cycle-AYB_FP_TOFIX_LAT] = {tof_err, tof_q};
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    if (!$value$plusargs("vectors=%s", in_path) || !$value$plusargs("results=%s", out_path)) begin
      $fatal(1, "usage: +vectors=<file> +results=<file>");
    end

    // READ
    fd = $fopen(in_path, "r");
    if (fd == 0) $fatal(1, "cannot open %0s", in_path);
    count = 0;
    while (count < MAX_VECTORS && $fscanf(
        fd,
        "%h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
        vec_mul_a[count],
        vec_mul_b[count],
        vec_add_a[count],
        vec_add_b[count],
        vec_add_sub[count],
        vec_cms_acc[count],
        vec_cms_x[count],
        vec_cms_y[count],
        vec_cms_conj[count],
        vec_rsq_a[count],
        vec_cvt_value[count],
        vec_cvt_scale[count],
        vec_tof_a[count],
        vec_tof_shift[count]
    ) == 14) begin
      count = count + 1;
    end
    if (!$feof(fd)) $fatal(1, "vector file not read to its end, %0d vectors read", count);
    $fclose(fd);
    if (count == 0) $fatal(1, "no vectors");

    // RUN
    cycle = 0;
    apply(0);
    while (cycle < count + DRAIN) begin
      @(negedge clk);
      capture();
      apply(cycle);
    end

    // WRITE
    fd = $fopen(out_path, "w");
    if (fd == 0) $fatal(1, "cannot open %0s", out_path);
    for (i = 0; i < count; i = i + 1) begin
      $fwrite(fd, "%h %h %h %h %h %h\n", res_mul[i], res_add[i], res_cms[i], res_rsq[i],
              res_cvt[i], res_tof[i]);
    end
    $fclose(fd);
    $display("tb_fp: %0d vectors", count);
    $finish;
  end

endmodule
