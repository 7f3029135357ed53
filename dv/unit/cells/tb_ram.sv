// tb_ram: unit harness of the RAM wrappers with parity: ers_ram_1r1w and ers_ram_1p each in a
// flip-flop size and macro sizes (banked and tiled from ers_ram_rf_macro / ers_ram_sp_macro),
// an ers_ram_1r1w without parity, and ers_ram_par alone (its store side driven by the bench).
// One clock and one reset (the wrappers' injection reset); each instance's ports appear as
// <instance>_<port>, its injection input as inj_load, inj_ram, inj_count, inj_all, and its
// parameters as par_w, par_depth, par_id and par_parity.
module tb_ram (
    input logic clk,
    input logic rst,
    // r2f: ers_ram_1r1w W = 20, DEPTH = 16 (flip-flops), RAM 4
    output logic [15:0] r2f_par_w,
    output logic [15:0] r2f_par_depth,
    output logic [7:0] r2f_par_id,
    output logic r2f_par_parity,
    input logic r2f_inj_load,
    input logic [3:0] r2f_inj_ram,
    input logic [7:0] r2f_inj_count,
    input logic r2f_inj_all,
    input logic r2f_wr_en,
    input logic [3:0] r2f_wr_addr,
    input logic [19:0] r2f_wr_data,
    input logic r2f_rd_en,
    input logic [3:0] r2f_rd_addr,
    output logic [19:0] r2f_rd_data,
    output logic [2:0] r2f_rd_perr,
    // r2m: ers_ram_1r1w W = 70, DEPTH = 160 (2 banks x 2 tiles of 128x64 macros), RAM 5
    output logic [15:0] r2m_par_w,
    output logic [15:0] r2m_par_depth,
    output logic [7:0] r2m_par_id,
    output logic r2m_par_parity,
    input logic r2m_inj_load,
    input logic [3:0] r2m_inj_ram,
    input logic [7:0] r2m_inj_count,
    input logic r2m_inj_all,
    input logic r2m_wr_en,
    input logic [7:0] r2m_wr_addr,
    input logic [69:0] r2m_wr_data,
    input logic r2m_rd_en,
    input logic [7:0] r2m_rd_addr,
    output logic [69:0] r2m_rd_data,
    output logic [8:0] r2m_rd_perr,
    // r2s: ers_ram_1r1w W = 130, DEPTH = 32 (4 tiles of 32x46 macros), RAM 0
    output logic [15:0] r2s_par_w,
    output logic [15:0] r2s_par_depth,
    output logic [7:0] r2s_par_id,
    output logic r2s_par_parity,
    input logic r2s_inj_load,
    input logic [3:0] r2s_inj_ram,
    input logic [7:0] r2s_inj_count,
    input logic r2s_inj_all,
    input logic r2s_wr_en,
    input logic [4:0] r2s_wr_addr,
    input logic [129:0] r2s_wr_data,
    input logic r2s_rd_en,
    input logic [4:0] r2s_rd_addr,
    output logic [129:0] r2s_rd_data,
    output logic [16:0] r2s_rd_perr,
    // r2n: ers_ram_1r1w W = 16, DEPTH = 8, PARITY = 0, RAM 1
    output logic [15:0] r2n_par_w,
    output logic [15:0] r2n_par_depth,
    output logic [7:0] r2n_par_id,
    output logic r2n_par_parity,
    input logic r2n_inj_load,
    input logic [3:0] r2n_inj_ram,
    input logic [7:0] r2n_inj_count,
    input logic r2n_inj_all,
    input logic r2n_wr_en,
    input logic [2:0] r2n_wr_addr,
    input logic [15:0] r2n_wr_data,
    input logic r2n_rd_en,
    input logic [2:0] r2n_rd_addr,
    output logic [15:0] r2n_rd_data,
    output logic [1:0] r2n_rd_perr,
    // p1f: ers_ram_1p W = 36, DEPTH = 32 (flip-flops), RAM 8
    output logic [15:0] p1f_par_w,
    output logic [15:0] p1f_par_depth,
    output logic [7:0] p1f_par_id,
    output logic p1f_par_parity,
    input logic p1f_inj_load,
    input logic [3:0] p1f_inj_ram,
    input logic [7:0] p1f_inj_count,
    input logic p1f_inj_all,
    input logic p1f_en,
    input logic p1f_we,
    input logic [4:0] p1f_addr,
    input logic [35:0] p1f_wr_data,
    output logic [35:0] p1f_rd_data,
    output logic [4:0] p1f_rd_perr,
    // p1m: ers_ram_1p W = 40, DEPTH = 512 (2 banks x 2 tiles of 256x32 macros), RAM 7
    output logic [15:0] p1m_par_w,
    output logic [15:0] p1m_par_depth,
    output logic [7:0] p1m_par_id,
    output logic p1m_par_parity,
    input logic p1m_inj_load,
    input logic [3:0] p1m_inj_ram,
    input logic [7:0] p1m_inj_count,
    input logic p1m_inj_all,
    input logic p1m_en,
    input logic p1m_we,
    input logic [8:0] p1m_addr,
    input logic [39:0] p1m_wr_data,
    output logic [39:0] p1m_rd_data,
    output logic [4:0] p1m_rd_perr,
    // par: ers_ram_par W = 20, RAM 6
    output logic [15:0] par_par_w,
    output logic [7:0] par_par_id,
    input logic par_inj_load,
    input logic [3:0] par_inj_ram,
    input logic [7:0] par_inj_count,
    input logic par_inj_all,
    input logic par_wr_en,
    input logic [19:0] par_wr_data,
    output logic [22:0] par_wr_store,
    input logic [22:0] par_rd_store,
    output logic [19:0] par_rd_data,
    output logic [2:0] par_rd_perr
);
  import ers_pkg::*;

  function automatic par_inj_t inj_of(logic load, logic [3:0] ram, logic [7:0] count, logic all);
    par_inj_t v;
    v.load  = load;
    v.ram   = par_ram_e'(ram);
    v.count = count;
    v.all   = all;
    return v;
  endfunction

  // ---------------------------------------------------------------- r2f
  assign r2f_par_w      = 16'd20;
  assign r2f_par_depth  = 16'd16;
  assign r2f_par_id     = 8'(PAR_CBUF);
  assign r2f_par_parity = 1'b1;
  ers_ram_1r1w #(
      .W     (20),
      .DEPTH (16),
      .PARITY(1'b1),
      .PAR_ID(PAR_CBUF)
  ) u_r2f (
      .clk    (clk),
      .rst    (rst),
      .inj    (inj_of(r2f_inj_load, r2f_inj_ram, r2f_inj_count, r2f_inj_all)),
      .wr_en  (r2f_wr_en),
      .wr_addr(r2f_wr_addr),
      .wr_data(r2f_wr_data),
      .rd_en  (r2f_rd_en),
      .rd_addr(r2f_rd_addr),
      .rd_data(r2f_rd_data),
      .rd_perr(r2f_rd_perr)
  );

  // ---------------------------------------------------------------- r2m
  assign r2m_par_w      = 16'd70;
  assign r2m_par_depth  = 16'd160;
  assign r2m_par_id     = 8'(PAR_ERRATA);
  assign r2m_par_parity = 1'b1;
  ers_ram_1r1w #(
      .W     (70),
      .DEPTH (160),
      .PARITY(1'b1),
      .PAR_ID(PAR_ERRATA)
  ) u_r2m (
      .clk    (clk),
      .rst    (rst),
      .inj    (inj_of(r2m_inj_load, r2m_inj_ram, r2m_inj_count, r2m_inj_all)),
      .wr_en  (r2m_wr_en),
      .wr_addr(r2m_wr_addr),
      .wr_data(r2m_wr_data),
      .rd_en  (r2m_rd_en),
      .rd_addr(r2m_rd_addr),
      .rd_data(r2m_rd_data),
      .rd_perr(r2m_rd_perr)
  );

  // ---------------------------------------------------------------- r2s
  assign r2s_par_w      = 16'd130;
  assign r2s_par_depth  = 16'd32;
  assign r2s_par_id     = 8'(PAR_ROB);
  assign r2s_par_parity = 1'b1;
  ers_ram_1r1w #(
      .W     (130),
      .DEPTH (32),
      .PARITY(1'b1),
      .PAR_ID(PAR_ROB)
  ) u_r2s (
      .clk    (clk),
      .rst    (rst),
      .inj    (inj_of(r2s_inj_load, r2s_inj_ram, r2s_inj_count, r2s_inj_all)),
      .wr_en  (r2s_wr_en),
      .wr_addr(r2s_wr_addr),
      .wr_data(r2s_wr_data),
      .rd_en  (r2s_rd_en),
      .rd_addr(r2s_rd_addr),
      .rd_data(r2s_rd_data),
      .rd_perr(r2s_rd_perr)
  );

  // ---------------------------------------------------------------- r2n
  assign r2n_par_w      = 16'd16;
  assign r2n_par_depth  = 16'd8;
  assign r2n_par_id     = 8'(PAR_WBUF_DATA);
  assign r2n_par_parity = 1'b0;
  ers_ram_1r1w #(
      .W     (16),
      .DEPTH (8),
      .PARITY(1'b0),
      .PAR_ID(PAR_WBUF_DATA)
  ) u_r2n (
      .clk    (clk),
      .rst    (rst),
      .inj    (inj_of(r2n_inj_load, r2n_inj_ram, r2n_inj_count, r2n_inj_all)),
      .wr_en  (r2n_wr_en),
      .wr_addr(r2n_wr_addr),
      .wr_data(r2n_wr_data),
      .rd_en  (r2n_rd_en),
      .rd_addr(r2n_rd_addr),
      .rd_data(r2n_rd_data),
      .rd_perr(r2n_rd_perr)
  );

  // ---------------------------------------------------------------- p1f
  assign p1f_par_w      = 16'd36;
  assign p1f_par_depth  = 16'd32;
  assign p1f_par_id     = 8'(PAR_TRACE);
  assign p1f_par_parity = 1'b1;
  ers_ram_1p #(
      .W     (36),
      .DEPTH (32),
      .PARITY(1'b1),
      .PAR_ID(PAR_TRACE)
  ) u_p1f (
      .clk    (clk),
      .rst    (rst),
      .inj    (inj_of(p1f_inj_load, p1f_inj_ram, p1f_inj_count, p1f_inj_all)),
      .en     (p1f_en),
      .we     (p1f_we),
      .addr   (p1f_addr),
      .wr_data(p1f_wr_data),
      .rd_data(p1f_rd_data),
      .rd_perr(p1f_rd_perr)
  );

  // ---------------------------------------------------------------- p1m
  assign p1m_par_w      = 16'd40;
  assign p1m_par_depth  = 16'd512;
  assign p1m_par_id     = 8'(PAR_PREFETCH);
  assign p1m_par_parity = 1'b1;
  ers_ram_1p #(
      .W     (40),
      .DEPTH (512),
      .PARITY(1'b1),
      .PAR_ID(PAR_PREFETCH)
  ) u_p1m (
      .clk    (clk),
      .rst    (rst),
      .inj    (inj_of(p1m_inj_load, p1m_inj_ram, p1m_inj_count, p1m_inj_all)),
      .en     (p1m_en),
      .we     (p1m_we),
      .addr   (p1m_addr),
      .wr_data(p1m_wr_data),
      .rd_data(p1m_rd_data),
      .rd_perr(p1m_rd_perr)
  );

  // ---------------------------------------------------------------- par
  assign par_par_w  = 16'd20;
  assign par_par_id = 8'(PAR_EFLAGS);
  ers_ram_par #(
      .W     (20),
      .PARITY(1'b1),
      .PAR_ID(PAR_EFLAGS)
  ) u_par (
      .clk     (clk),
      .rst     (rst),
      .inj     (inj_of(par_inj_load, par_inj_ram, par_inj_count, par_inj_all)),
      .wr_en   (par_wr_en),
      .wr_data (par_wr_data),
      .wr_store(par_wr_store),
      .rd_store(par_rd_store),
      .rd_data (par_rd_data),
      .rd_perr (par_rd_perr)
  );
endmodule
