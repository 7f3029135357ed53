// tb_cells: one harness for all common-cell benches, so that they share one build.
// Each instance is one cell harness (tb_fifo, tb_skid, tb_rr_arb, tb_wrr_arb, tb_cdc)
// with its own parameters; its ports appear here as <instance>_<port>, and a test drives
// one instance through that prefix. The clocks of the other instances stay idle.
module tb_cells (
    // fifo_d4: tb_fifo W = 8, DEPTH = 4
    input logic fifo_d4_clk,
    input logic fifo_d4_rst,
    output logic [7:0] fifo_d4_par_w,
    output logic [7:0] fifo_d4_par_depth,
    input logic fifo_d4_wr_valid,
    output logic fifo_d4_wr_ready,
    input logic [7:0] fifo_d4_wr_data,
    output logic fifo_d4_rd_valid,
    input logic fifo_d4_rd_ready,
    output logic [7:0] fifo_d4_rd_data,
    output logic [2:0] fifo_d4_count,
    // fifo_d5: tb_fifo W = 13, DEPTH = 5
    input logic fifo_d5_clk,
    input logic fifo_d5_rst,
    output logic [7:0] fifo_d5_par_w,
    output logic [7:0] fifo_d5_par_depth,
    input logic fifo_d5_wr_valid,
    output logic fifo_d5_wr_ready,
    input logic [12:0] fifo_d5_wr_data,
    output logic fifo_d5_rd_valid,
    input logic fifo_d5_rd_ready,
    output logic [12:0] fifo_d5_rd_data,
    output logic [2:0] fifo_d5_count,
    // fifo_d1: tb_fifo W = 3, DEPTH = 1
    input logic fifo_d1_clk,
    input logic fifo_d1_rst,
    output logic [7:0] fifo_d1_par_w,
    output logic [7:0] fifo_d1_par_depth,
    input logic fifo_d1_wr_valid,
    output logic fifo_d1_wr_ready,
    input logic [2:0] fifo_d1_wr_data,
    output logic fifo_d1_rd_valid,
    input logic fifo_d1_rd_ready,
    output logic [2:0] fifo_d1_rd_data,
    output logic fifo_d1_count,
    // skid: tb_skid W = 12
    input logic skid_clk,
    input logic skid_rst,
    output logic [7:0] skid_par_w,
    input logic skid_in_valid,
    output logic skid_in_ready,
    input logic [11:0] skid_in_data,
    output logic skid_out_valid,
    input logic skid_out_ready,
    output logic [11:0] skid_out_data,
    // rr_n4: tb_rr_arb N = 4
    input logic rr_n4_clk,
    input logic rr_n4_rst,
    output logic [7:0] rr_n4_par_n,
    input logic [3:0] rr_n4_req,
    input logic rr_n4_accept,
    output logic [3:0] rr_n4_grant,
    // rr_n5: tb_rr_arb N = 5
    input logic rr_n5_clk,
    input logic rr_n5_rst,
    output logic [7:0] rr_n5_par_n,
    input logic [4:0] rr_n5_req,
    input logic rr_n5_accept,
    output logic [4:0] rr_n5_grant,
    // rr_n1: tb_rr_arb N = 1
    input logic rr_n1_clk,
    input logic rr_n1_rst,
    output logic [7:0] rr_n1_par_n,
    input logic rr_n1_req,
    input logic rr_n1_accept,
    output logic rr_n1_grant,
    // wrr_n8: tb_wrr_arb N = 8, WW = 8
    input logic wrr_n8_clk,
    input logic wrr_n8_rst,
    output logic [7:0] wrr_n8_par_n,
    output logic [7:0] wrr_n8_par_ww,
    input logic [7:0] wrr_n8_req,
    input logic [63:0] wrr_n8_weight,
    input logic wrr_n8_accept,
    output logic [7:0] wrr_n8_grant,
    // wrr_n3: tb_wrr_arb N = 3, WW = 3
    input logic wrr_n3_clk,
    input logic wrr_n3_rst,
    output logic [7:0] wrr_n3_par_n,
    output logic [7:0] wrr_n3_par_ww,
    input logic [2:0] wrr_n3_req,
    input logic [8:0] wrr_n3_weight,
    input logic wrr_n3_accept,
    output logic [2:0] wrr_n3_grant,
    // cdc: tb_cdc W = 16
    output logic [7:0] cdc_par_w,
    input logic cdc_src_clk,
    input logic cdc_src_rst,
    input logic cdc_src_valid,
    output logic cdc_src_ready,
    input logic [15:0] cdc_src_data,
    input logic cdc_dst_clk,
    input logic cdc_dst_rst,
    output logic cdc_dst_valid,
    output logic [15:0] cdc_dst_data
);
  tb_fifo #(
      .W(8),
      .DEPTH(4)
  ) u_fifo_d4 (
      .clk(fifo_d4_clk),
      .rst(fifo_d4_rst),
      .par_w(fifo_d4_par_w),
      .par_depth(fifo_d4_par_depth),
      .wr_valid(fifo_d4_wr_valid),
      .wr_ready(fifo_d4_wr_ready),
      .wr_data(fifo_d4_wr_data),
      .rd_valid(fifo_d4_rd_valid),
      .rd_ready(fifo_d4_rd_ready),
      .rd_data(fifo_d4_rd_data),
      .count(fifo_d4_count)
  );
  tb_fifo #(
      .W(13),
      .DEPTH(5)
  ) u_fifo_d5 (
      .clk(fifo_d5_clk),
      .rst(fifo_d5_rst),
      .par_w(fifo_d5_par_w),
      .par_depth(fifo_d5_par_depth),
      .wr_valid(fifo_d5_wr_valid),
      .wr_ready(fifo_d5_wr_ready),
      .wr_data(fifo_d5_wr_data),
      .rd_valid(fifo_d5_rd_valid),
      .rd_ready(fifo_d5_rd_ready),
      .rd_data(fifo_d5_rd_data),
      .count(fifo_d5_count)
  );
  tb_fifo #(
      .W(3),
      .DEPTH(1)
  ) u_fifo_d1 (
      .clk(fifo_d1_clk),
      .rst(fifo_d1_rst),
      .par_w(fifo_d1_par_w),
      .par_depth(fifo_d1_par_depth),
      .wr_valid(fifo_d1_wr_valid),
      .wr_ready(fifo_d1_wr_ready),
      .wr_data(fifo_d1_wr_data),
      .rd_valid(fifo_d1_rd_valid),
      .rd_ready(fifo_d1_rd_ready),
      .rd_data(fifo_d1_rd_data),
      .count(fifo_d1_count)
  );
  tb_skid #(
      .W(12)
  ) u_skid (
      .clk(skid_clk),
      .rst(skid_rst),
      .par_w(skid_par_w),
      .in_valid(skid_in_valid),
      .in_ready(skid_in_ready),
      .in_data(skid_in_data),
      .out_valid(skid_out_valid),
      .out_ready(skid_out_ready),
      .out_data(skid_out_data)
  );
  tb_rr_arb #(
      .N(4)
  ) u_rr_n4 (
      .clk(rr_n4_clk),
      .rst(rr_n4_rst),
      .par_n(rr_n4_par_n),
      .req(rr_n4_req),
      .accept(rr_n4_accept),
      .grant(rr_n4_grant)
  );
  tb_rr_arb #(
      .N(5)
  ) u_rr_n5 (
      .clk(rr_n5_clk),
      .rst(rr_n5_rst),
      .par_n(rr_n5_par_n),
      .req(rr_n5_req),
      .accept(rr_n5_accept),
      .grant(rr_n5_grant)
  );
  tb_rr_arb #(
      .N(1)
  ) u_rr_n1 (
      .clk(rr_n1_clk),
      .rst(rr_n1_rst),
      .par_n(rr_n1_par_n),
      .req(rr_n1_req),
      .accept(rr_n1_accept),
      .grant(rr_n1_grant)
  );
  tb_wrr_arb #(
      .N (8),
      .WW(8)
  ) u_wrr_n8 (
      .clk(wrr_n8_clk),
      .rst(wrr_n8_rst),
      .par_n(wrr_n8_par_n),
      .par_ww(wrr_n8_par_ww),
      .req(wrr_n8_req),
      .weight(wrr_n8_weight),
      .accept(wrr_n8_accept),
      .grant(wrr_n8_grant)
  );
  tb_wrr_arb #(
      .N (3),
      .WW(3)
  ) u_wrr_n3 (
      .clk(wrr_n3_clk),
      .rst(wrr_n3_rst),
      .par_n(wrr_n3_par_n),
      .par_ww(wrr_n3_par_ww),
      .req(wrr_n3_req),
      .weight(wrr_n3_weight),
      .accept(wrr_n3_accept),
      .grant(wrr_n3_grant)
  );
  tb_cdc #(
      .W(16)
  ) u_cdc (
      .par_w(cdc_par_w),
      .src_clk(cdc_src_clk),
      .src_rst(cdc_src_rst),
      .src_valid(cdc_src_valid),
      .src_ready(cdc_src_ready),
      .src_data(cdc_src_data),
      .dst_clk(cdc_dst_clk),
      .dst_rst(cdc_dst_rst),
      .dst_valid(cdc_dst_valid),
      .dst_data(cdc_dst_data)
  );
endmodule
