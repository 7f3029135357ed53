// tb_fv: runs the proof harnesses' properties in Verilator under random stimulus, with resets
// under traffic, so that each property of the formal target is also checked as concurrent SVA
// in simulation. Self-checking: any failing assertion stops the run with an error; the run
// ends with a "tb_fv: N cycles" line.
module tb_fv;
  localparam int CYCLES = 200000;
  localparam int RESET_EVERY = 5000;  // a reset pulse under traffic at this period

  logic clk = 1'b0;
  logic rst = 1'b1;
  int cycle = 0;

  // Random stimulus, drawn at the falling edge so that it is stable at the rising edge.
  logic fifo3_wr_valid;
  logic fifo3_rd_ready;
  logic fifo4_wr_valid;
  logic fifo4_rd_ready;
  logic skid_in_valid;
  logic skid_out_ready;
  logic [2:0] rr3_req;
  logic rr3_accept;
  logic [3:0] rr4_req;
  logic rr4_accept;
  logic [3:0] wrr_req;
  logic wrr_accept;
  logic [3:0][1:0] wrr_weight;
  logic [1:0][1:0] cnt_inc;
  logic cnt_snap;
  // Credit counters (MAX 3 and 8): the users' rules, take only while avail, give only while
  // units are held or with a take, are applied to random requests.
  logic cr3_take_req;
  logic cr3_give_req;
  logic cr3_take;
  logic cr3_give;
  logic cr3_avail;
  logic [1:0] cr3_count;
  logic cr8_take_req;
  logic cr8_give_req;
  logic cr8_take;
  logic cr8_give;
  logic cr8_avail;
  logic [3:0] cr8_count;

  always #1 clk = ~clk;

  always @(negedge clk) begin
    cycle          <= cycle + 1;
    rst            <= (cycle < 3) || (cycle % RESET_EVERY == 0);
    fifo3_wr_valid <= ($urandom % 3) != 0;
    fifo3_rd_ready <= ($urandom % 2) != 0;
    fifo4_wr_valid <= ($urandom % 2) != 0;
    fifo4_rd_ready <= ($urandom % 3) != 0;
    skid_in_valid  <= ($urandom % 4) != 0;
    skid_out_ready <= ($urandom % 3) != 0;
    rr3_req        <= 3'($urandom);
    rr3_accept     <= ($urandom % 4) != 0;
    rr4_req        <= 4'($urandom) | 4'($urandom);
    rr4_accept     <= ($urandom % 4) != 0;
    wrr_req        <= 4'($urandom) | 4'($urandom);
    wrr_accept     <= ($urandom % 4) != 0;
    cnt_inc        <= 4'($urandom);
    cnt_snap       <= ($urandom % 40) == 0;  // periods long enough to saturate, some not
    // Phases that fill and empty the counters: take more often than give, then the reverse.
    cr3_take_req   <= ($urandom % 4) < ((cycle % 200 < 100) ? 3 : 1);
    cr3_give_req   <= ($urandom % 4) < ((cycle % 200 < 100) ? 1 : 3);
    cr8_take_req   <= ($urandom % 4) < ((cycle % 300 < 150) ? 3 : 1);
    cr8_give_req   <= ($urandom % 4) < ((cycle % 300 < 150) ? 1 : 3);
    // Weights change only inside a reset, as the proof assumes.
    if (cycle % RESET_EVERY == 0) wrr_weight <= 8'($urandom);
    if (cycle == CYCLES) begin
      $display("tb_fv: %0d cycles", cycle);
      $finish;
    end
  end

  assign cr3_take = cr3_take_req && cr3_avail;
  assign cr3_give = cr3_give_req && (cr3_count != '0 || cr3_take);
  assign cr8_take = cr8_take_req && cr8_avail;
  assign cr8_give = cr8_give_req && (cr8_count != '0 || cr8_take);

  ers_fv_fifo #(
      .W    (3),
      .DEPTH(3)
  ) u_fifo3 (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(fifo3_wr_valid),
      .wr_data (u_fifo3.wr_seq),
      .wr_ready(),
      .rd_ready(fifo3_rd_ready),
      .rd_valid(),
      .rd_data (),
      .count   ()
  );

  ers_fv_fifo #(
      .W    (3),
      .DEPTH(4)
  ) u_fifo4 (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(fifo4_wr_valid),
      .wr_data (u_fifo4.wr_seq),
      .wr_ready(),
      .rd_ready(fifo4_rd_ready),
      .rd_valid(),
      .rd_data (),
      .count   ()
  );

  ers_fv_skid #(
      .W(3)
  ) u_skid (
      .clk      (clk),
      .rst      (rst),
      .in_valid (skid_in_valid),
      .in_data  (u_skid.in_seq),
      .in_ready (),
      .out_ready(skid_out_ready),
      .out_valid(),
      .out_data ()
  );

  ers_fv_rr_arb #(
      .N(3)
  ) u_rr3 (
      .clk   (clk),
      .rst   (rst),
      .req   (rr3_req),
      .accept(rr3_accept),
      .grant ()
  );

  ers_fv_rr_arb #(
      .N(4)
  ) u_rr4 (
      .clk   (clk),
      .rst   (rst),
      .req   (rr4_req),
      .accept(rr4_accept),
      .grant ()
  );

  ers_fv_wrr_arb #(
      .N (4),
      .WW(2)
  ) u_wrr (
      .clk   (clk),
      .rst   (rst),
      .req   (wrr_req),
      .weight(wrr_weight),
      .accept(wrr_accept),
      .grant ()
  );

  ers_fv_dbg_cnt #(
      .N    (2),
      .LO_W (3),
      .HI_W (2),
      .INC_W(2)
  ) u_dbg_cnt (
      .clk     (clk),
      .rst     (rst),
      .inc     (cnt_inc),
      .snap    (cnt_snap),
      .snap_val()
  );

  ers_fv_credit #(
      .MAX(3)
  ) u_credit3 (
      .clk  (clk),
      .rst  (rst),
      .take (cr3_take),
      .give (cr3_give),
      .avail(cr3_avail),
      .count(cr3_count)
  );

  ers_fv_credit #(
      .MAX(8)
  ) u_credit8 (
      .clk  (clk),
      .rst  (rst),
      .take (cr8_take),
      .give (cr8_give),
      .avail(cr8_avail),
      .count(cr8_count)
  );
endmodule
