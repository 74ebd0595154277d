// Gate-level build glue, not product RTL: picks the sequencer netlist mapped for LANE.
// PORT MAP
`define AYB_SEQ_PORTS \
    .clk            (clk),  \
    .rst_n          (rst_n),  \
    .seq_flush      (seq_flush),  \
    .seq_sweep_start(seq_sweep_start),  \
    .seq_piv        (seq_piv),  \
    .seq_scale_go   (seq_scale_go),  \
    .seq_tzg_start  (seq_tzg_start),  \
    .seq_back_start (seq_back_start),  \
    .seq_back_row   (seq_back_row),  \
    .seq_done       (seq_done),  \
    .op_valid       (op_valid),  \
    .op_ram_rd      (op_ram_rd),  \
    .op_rhs_rd      (op_rhs_rd),  \
    .op_ram_addr    (op_ram_addr),  \
    .op_rhs_addr    (op_rhs_addr),  \
    .op_acc_ram     (op_acc_ram),  \
    .op_acc_rhs     (op_acc_rhs),  \
    .op_x_rhs       (op_x_rhs),  \
    .op_y_ram       (op_y_ram),  \
    .op_conj        (op_conj),  \
    .op_wr_ram      (op_wr_ram),  \
    .op_wr_rhs      (op_wr_rhs),  \
    .op_tag         (op_tag),  \
    .op_sel         (op_sel)

module ayb_solver_seq #(
    parameter integer LANE = 0
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        seq_flush,
    input  wire        seq_sweep_start,
    input  wire [ 6:0] seq_piv,
    input  wire        seq_scale_go,
    input  wire        seq_tzg_start,
    input  wire        seq_back_start,
    input  wire [ 5:0] seq_back_row,
    output wire        seq_done,
    output wire        op_valid,
    output wire        op_ram_rd,
    output wire        op_rhs_rd,
    output wire [ 7:0] op_ram_addr,
    output wire [ 5:0] op_rhs_addr,
    output wire        op_acc_ram,
    output wire        op_acc_rhs,
    output wire        op_x_rhs,
    output wire        op_y_ram,
    output wire        op_conj,
    output wire        op_wr_ram,
    output wire        op_wr_rhs,
    output wire [12:0] op_tag,
    output wire [27:0] op_sel
);

  generate
    case (LANE)
      0: begin : g_lane0
        ayb_solver_seq_lane0 u_netlist (`AYB_SEQ_PORTS);
      end
      1: begin : g_lane1
        ayb_solver_seq_lane1 u_netlist (`AYB_SEQ_PORTS);
      end
      2: begin : g_lane2
        ayb_solver_seq_lane2 u_netlist (`AYB_SEQ_PORTS);
      end
      3: begin : g_lane3
        ayb_solver_seq_lane3 u_netlist (`AYB_SEQ_PORTS);
      end
      4: begin : g_lane4
        ayb_solver_seq_lane4 u_netlist (`AYB_SEQ_PORTS);
      end
      5: begin : g_lane5
        ayb_solver_seq_lane5 u_netlist (`AYB_SEQ_PORTS);
      end
      6: begin : g_lane6
        ayb_solver_seq_lane6 u_netlist (`AYB_SEQ_PORTS);
      end
      7: begin : g_lane7
        ayb_solver_seq_lane7 u_netlist (`AYB_SEQ_PORTS);
      end
      default: begin : g_none
        initial begin
          $display("FAIL: no sequencer netlist for LANE %0d", LANE);
          $finish;
        end
      end
    endcase
  endgenerate

`undef AYB_SEQ_PORTS

endmodule
