// ers_regs_chk: checker bound into ers_regs_axil (AXI4-Lite side of the register block).
// Checks, outside the register-domain reset: an access being sent or waiting for its answer
// is answered within RSP_LIMIT reg cycles, whatever the core domain does (no hang through a
// core-domain reset); while the core-domain reset is seen, no access leaves towards the core
// and an access in flight is answered SLVERR in the next cycle; a response from the core is
// only taken while an access waits for it. Handshake registers: each READY falls only at a
// handshake whose access is not taken in that cycle and rises only when its access is taken;
// an access is taken only in ST_IDLE, one at a time, with its requests held or arriving;
// BVALID and RVALID are exactly the response state of a write or a read. Core side of the
// crossings: a request enters the register file only while no access is in it and neither reset
// is seen, and an answer that is passed finds the response crossing free. Parity error
// capture (core domain): a report sets ERR_CAUSE.PARITY and IRQ_STATUS.ERROR in the next cycle;
// PAR_CAPTURE.VALID always equals ERR_CAUSE.PARITY; an empty capture (or one being cleared)
// takes the lowest reporting RAM and its address, and a valid one not cleared holds.
module ers_regs_chk
  import ers_pkg::*;
#(
    parameter int RSP_LIMIT = 256  // reg cycles from the address handshake to the answer
) (
    input logic clk,
    input logic rst,
    input logic [1:0] state,  // ST_IDLE, ST_SEND, ST_WAIT, ST_RESP of ers_regs_axil
    input logic core_down,  // core-domain reset seen in reg_clk
    input logic req_send,  // request handed to the crossing
    input logic rsp_valid,  // response out of the crossing
    input logic rsp_err,  // registered error of the answer
    input logic cur_we,  // the access in progress is a write
    input logic awready,  // READY registers: high while their entry is empty
    input logic wready,
    input logic arready,
    input logic aw_hs,  // request handshakes
    input logic w_hs,
    input logic ar_hs,
    input logic take_wr,  // a write or read access starts
    input logic take_rd,
    input logic bvalid,  // BVALID and RVALID registers
    input logic rvalid,
    // parity error capture (core domain)
    input logic core_clk,
    input logic core_rst,
    input logic core_req,  // request pulse into the register file
    input logic core_rsp,  // answer pulse of the register file
    input logic core_pend,  // an access is in the register file
    input logic core_drop,  // its answer is dropped (reg_rst seen)
    input logic reg_down,  // reg_rst seen in core_clk
    input logic rsp_free,  // response crossing free (src_ready)
    input logic [N_PAR_RAMS-1:0] perr_valid,
    input logic [N_PAR_RAMS-1:0][PAR_ADDR_W-1:0] perr_addr,
    input logic pcap_valid,
    input logic [PAR_RAM_W-1:0] pcap_ram,
    input logic [PAR_ADDR_W-1:0] pcap_addr,
    input logic pcap_clr,  // ERR_CAUSE.PARITY written with 1
    input logic cause_parity,  // ERR_CAUSE.PARITY
    input logic irq_error  // IRQ_STATUS.ERROR
);

  // The checks start once the synchronized reset has been seen asserted: before it every
  // register holds a random initial value.
  logic rst_seen;
  logic chk_off;
  initial rst_seen = 1'b0;
  always @(posedge clk) if (rst) rst_seen <= 1'b1;
  assign chk_off = rst || !rst_seen;
  localparam logic [1:0] ST_IDLE = 2'd0;
  localparam logic [1:0] ST_SEND = 2'd1;
  localparam logic [1:0] ST_WAIT = 2'd2;
  localparam logic [1:0] ST_RESP = 2'd3;
  localparam int CNT_W = $clog2(RSP_LIMIT + 1);

  logic [CNT_W-1:0] wait_cnt;

  always_ff @(posedge clk) begin
    if (rst || !(state == ST_SEND || state == ST_WAIT)) wait_cnt <= '0;
    else if (wait_cnt != CNT_W'(RSP_LIMIT)) wait_cnt <= wait_cnt + CNT_W'(1);
  end

  a_no_hang :
  assert property (@(posedge clk) disable iff (chk_off) wait_cnt < CNT_W'(RSP_LIMIT))
  else $error("ers_regs: register access unanswered for %0d reg cycles", RSP_LIMIT);

  a_no_send_in_reset :
  assert property (@(posedge clk) disable iff (chk_off) core_down |-> !req_send)
  else $error("ers_regs: request sent to the core domain during its reset");

  a_abort_slverr :
  assert property (@(posedge clk) disable iff (chk_off)
      core_down && (state == ST_SEND || state == ST_WAIT) |=> state == ST_RESP && rsp_err)
  else $error("ers_regs: access in flight at a core reset not answered SLVERR");

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (chk_off) rsp_valid |-> state == ST_WAIT)
  else $error("ers_regs: response from the core domain with no access waiting");

  // READY of AW, W and AR in the previous cycle, its handshakes not taken at once (the entry
  // fills) and its accesses taken (the entry empties).
  logic [2:0] rdy_q;
  logic [2:0] fill_q;
  logic [2:0] take_q;
  logic [2:0] rdy;
  assign rdy = {awready, wready, arready};
  always_ff @(posedge clk) begin
    rdy_q  <= rdy;
    fill_q <= {aw_hs && !take_wr, w_hs && !take_wr, ar_hs && !take_rd};
    take_q <= {take_wr, take_wr, take_rd};
  end

  a_ready_fall :
  assert property (@(posedge clk) disable iff (chk_off) (rdy_q & ~rdy & ~fill_q) == '0)
  else $error("ers_regs: READY fell without a handshake held in its entry");

  a_ready_rise :
  assert property (@(posedge clk) disable iff (chk_off) (~rdy_q & rdy & ~take_q) == '0)
  else $error("ers_regs: READY rose (entry dropped) without its access being taken");

  a_take :
  assert property (@(posedge clk) disable iff (chk_off) take_wr || take_rd |->
      state == ST_IDLE && !(take_wr && take_rd)
      && (!take_wr || ((!awready || aw_hs) && (!wready || w_hs)))
      && (!take_rd || !arready || ar_hs))
  else $error("ers_regs: access taken outside ST_IDLE, twice, or without its requests");

  a_resp_valid :
  assert property (@(posedge clk) disable iff (chk_off)
      bvalid == (state == ST_RESP && cur_we) && rvalid == (state == ST_RESP && !cur_we))
  else $error("ers_regs: BVALID or RVALID differs from the response state");

  // ---------------------------------------------------------------- parity error capture
  logic core_rst_seen;
  logic core_off;
  logic [PAR_RAM_W-1:0] low_ram;  // lowest reporting RAM, by a search of its own
  logic [PAR_ADDR_W-1:0] low_addr;
  logic low_found;
  initial core_rst_seen = 1'b0;
  always @(posedge core_clk) if (core_rst) core_rst_seen <= 1'b1;
  assign core_off = core_rst || !core_rst_seen;

  // A request pulse in the first cycle of reg_down comes from before that reset (the pulse is
  // a register); later ones must wait for the release.
  logic reg_down_q;
  always_ff @(posedge core_clk) reg_down_q <= reg_down;

  a_core_one_access :
  assert property (@(posedge core_clk) disable iff (core_off)
      core_req |-> !core_pend && !core_drop && !reg_down_q)
  else $error("ers_regs: a request entered the register file during an access or a reset");

  a_core_rsp_free :
  assert property (@(posedge core_clk) disable iff (core_off)
      core_rsp && !core_drop && !reg_down |-> rsp_free)
  else $error("ers_regs: an answer was passed while the response crossing was busy");

  always_comb begin
    low_ram   = '0;
    low_addr  = '0;
    low_found = 1'b0;
    for (int r = 0; r < N_PAR_RAMS; r++) begin
      if (perr_valid[r] && !low_found) begin
        low_ram   = PAR_RAM_W'(r);
        low_addr  = perr_addr[r];
        low_found = 1'b1;
      end
    end
  end

  a_perr_cause :
  assert property (@(posedge core_clk) disable iff (core_off)
      perr_valid != '0 |=> cause_parity && irq_error)
  else $error("ers_regs: a parity error report set no ERR_CAUSE.PARITY or IRQ_STATUS.ERROR");

  a_pcap_valid :
  assert property (@(posedge core_clk) disable iff (core_off) pcap_valid == cause_parity)
  else $error("ers_regs: PAR_CAPTURE.VALID differs from ERR_CAUSE.PARITY");

  logic [ PAR_RAM_W-1:0] low_ram_q;
  logic [PAR_ADDR_W-1:0] low_addr_q;
  logic [ PAR_RAM_W-1:0] pcap_ram_q;
  logic [PAR_ADDR_W-1:0] pcap_addr_q;
  always_ff @(posedge core_clk) begin
    low_ram_q   <= low_ram;
    low_addr_q  <= low_addr;
    pcap_ram_q  <= pcap_ram;
    pcap_addr_q <= pcap_addr;
  end

  a_pcap_load :
  assert property (@(posedge core_clk) disable iff (core_off)
      perr_valid != '0 && (!pcap_valid || pcap_clr) |=>
      pcap_valid && pcap_ram == low_ram_q && pcap_addr == low_addr_q)
  else $error("ers_regs: PAR_CAPTURE did not take the lowest reporting RAM and its address");

  a_pcap_hold :
  assert property (@(posedge core_clk) disable iff (core_off)
      pcap_valid && !pcap_clr |=> pcap_valid && pcap_ram == pcap_ram_q && pcap_addr == pcap_addr_q)
  else $error("ers_regs: a valid PAR_CAPTURE changed before its clear");

  a_pcap_clear :
  assert property (@(posedge core_clk) disable iff (core_off)
      pcap_clr && perr_valid == '0 |=> !pcap_valid)
  else $error("ers_regs: clearing ERR_CAUSE.PARITY left PAR_CAPTURE.VALID set");
endmodule
