// ers_chk_axi4: protocol checker of the engine's AXI4 manager port, bound to ers_top.
// Outside reset: valid and ready never X, payload never X while valid; every channel holds
// valid and its payload until ready; AW and AR bursts are INCR, full bus width, at most 16
// beats, never cross 4 KB, not locked, CACHE and PROT the given constants; ARID and
// AWID name a read stream and a write channel; at most MAX_RD read and MAX_WR write bursts
// outstanding; WLAST marks the last beat of its AW burst (W may also run ahead of AW); R and B
// only for IDs with an outstanding burst, RLAST on the right beat, B only after the burst's
// last W beat.
module ers_chk_axi4 #(
    parameter int DW = 128,
    parameter int MAX_RD = 16,
    parameter int MAX_WR = 8,
    parameter int N_RD_IDS = 5,
    parameter int N_WR_IDS = 3,
    parameter logic [3:0] CACHE = 4'b0011,  // the integration guide's constant attributes
    parameter logic [2:0] PROT = 3'b000
) (
    input logic            clk,
    input logic            rst,
    // write address
    input logic [     3:0] awid,
    input logic [    63:0] awaddr,
    input logic [     7:0] awlen,
    input logic [     2:0] awsize,
    input logic [     1:0] awburst,
    input logic            awlock,
    input logic [     3:0] awcache,
    input logic [     2:0] awprot,
    input logic            awvalid,
    input logic            awready,
    // write data
    input logic [  DW-1:0] wdata,
    input logic [DW/8-1:0] wstrb,
    input logic            wlast,
    input logic            wvalid,
    input logic            wready,
    // write response
    input logic [     3:0] bid,
    input logic [     1:0] bresp,
    input logic            bvalid,
    input logic            bready,
    // read address
    input logic [     3:0] arid,
    input logic [    63:0] araddr,
    input logic [     7:0] arlen,
    input logic [     2:0] arsize,
    input logic [     1:0] arburst,
    input logic            arlock,
    input logic [     3:0] arcache,
    input logic [     2:0] arprot,
    input logic            arvalid,
    input logic            arready,
    // read data
    input logic [     3:0] rid,
    input logic [  DW-1:0] rdata,
    input logic [     1:0] rresp,
    input logic            rlast,
    input logic            rvalid,
    input logic            rready
);

  // The checks start once the synchronized reset has been seen asserted: before it every
  // register holds a random initial value.
  logic rst_seen;
  logic chk_off;
  initial rst_seen = 1'b0;
  always @(posedge clk) if (rst) rst_seen <= 1'b1;
  assign chk_off = rst || !rst_seen;

  localparam int NB = DW / 8;
  localparam logic [2:0] FULL_SIZE = 3'($clog2(NB));
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int MAX_LEN = 15;
  localparam int N_IDS = 16;
  localparam int CW = 16;

  logic aw_hs;
  logic w_hs;
  logic b_hs;
  logic ar_hs;
  logic r_hs;
  assign aw_hs = awvalid && awready;
  assign w_hs  = wvalid && wready;
  assign b_hs  = bvalid && bready;
  assign ar_hs = arvalid && arready;
  assign r_hs  = rvalid && rready;

  // Bytes from the bus-aligned start of a burst to its end, and to the next 4 KB boundary.
  function automatic logic [13:0] burst_end(input logic [11:0] addr, input logic [7:0] len);
    logic [13:0] start;
    start = {2'b00, addr} & ~14'(NB - 1);
    return start + (14'(len) + 14'd1) * 14'(NB);
  endfunction

  // ---------------------------------------------------------------- known values
  a_known_ctrl :
  assert property (@(posedge clk) disable iff (chk_off) !$isunknown(
      {awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready}
  ))
  else $error("axi4: valid or ready is X");

  a_known_aw :
  assert property (@(posedge clk) disable iff (chk_off) awvalid |-> !$isunknown(
      {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot}
  ))
  else $error("axi4: AW payload X while valid");

  a_known_w :
  assert property (@(posedge clk) disable iff (chk_off) wvalid |-> !$isunknown(
      {wdata, wstrb, wlast}
  ))
  else $error("axi4: W payload X while valid");

  a_known_ar :
  assert property (@(posedge clk) disable iff (chk_off) arvalid |-> !$isunknown(
      {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot}
  ))
  else $error("axi4: AR payload X while valid");

  // ---------------------------------------------------------------- handshake stability
  a_aw_stable :
  assert property (@(posedge clk) disable iff (chk_off) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot}
  ))
  else $error("axi4: AW dropped or changed before AWREADY");

  a_w_stable :
  assert property (@(posedge clk) disable iff (chk_off) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("axi4: W dropped or changed before WREADY");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (chk_off) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot}
  ))
  else $error("axi4: AR dropped or changed before ARREADY");

  a_r_stable :
  assert property (@(posedge clk) disable iff (chk_off) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ))
  else $error("axi4: R dropped or changed before RREADY (memory model)");

  a_b_stable :
  assert property (@(posedge clk) disable iff (chk_off) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else $error("axi4: B dropped or changed before BREADY (memory model)");

  // ---------------------------------------------------------------- burst rules
  a_aw_burst :
  assert property (@(posedge clk) disable iff (chk_off) awvalid |->
      awburst == BURST_INCR && awsize == FULL_SIZE && awlen <= 8'(MAX_LEN) && !awlock)
  else $error("axi4: AW burst not INCR, full width, <= 16 beats and unlocked");

  a_ar_burst :
  assert property (@(posedge clk) disable iff (chk_off) arvalid |->
      arburst == BURST_INCR && arsize == FULL_SIZE && arlen <= 8'(MAX_LEN) && !arlock)
  else $error("axi4: AR burst not INCR, full width, <= 16 beats and unlocked");

  a_aw_4k :
  assert property (@(posedge clk) disable iff (chk_off) awvalid |-> burst_end(
      awaddr[11:0], awlen
  ) <= 14'd4096)
  else $error("axi4: AW burst crosses 4 KB");

  a_ar_4k :
  assert property (@(posedge clk) disable iff (chk_off) arvalid |-> burst_end(
      araddr[11:0], arlen
  ) <= 14'd4096)
  else $error("axi4: AR burst crosses 4 KB");

  // CACHE and PROT: the same value on every AW and every AR burst (idle values are free).
  logic       aw_attr_seen;
  logic [6:0] aw_attr;
  logic       ar_attr_seen;
  logic [6:0] ar_attr;

  always_ff @(posedge clk) begin
    if (rst) begin
      aw_attr_seen <= 1'b0;
      ar_attr_seen <= 1'b0;
    end else begin
      if (awvalid) aw_attr_seen <= 1'b1;
      if (arvalid) ar_attr_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (awvalid && !aw_attr_seen) aw_attr <= {awcache, awprot};
    if (arvalid && !ar_attr_seen) ar_attr <= {arcache, arprot};
  end

  a_aw_attr_value :
  assert property (@(posedge clk) disable iff (chk_off) awvalid |-> awcache == CACHE && awprot == PROT)
  else $error("axi4: AWCACHE/AWPROT %b/%b, expected %b/%b", awcache, awprot, CACHE, PROT);

  a_ar_attr_value :
  assert property (@(posedge clk) disable iff (chk_off) arvalid |-> arcache == CACHE && arprot == PROT)
  else $error("axi4: ARCACHE/ARPROT %b/%b, expected %b/%b", arcache, arprot, CACHE, PROT);

  a_aw_attr_const :
  assert property (@(posedge clk) disable iff (chk_off) awvalid && aw_attr_seen |->
      {awcache, awprot} == aw_attr)
  else $error("axi4: AWCACHE/AWPROT differ between bursts");

  a_ar_attr_const :
  assert property (@(posedge clk) disable iff (chk_off) arvalid && ar_attr_seen |->
      {arcache, arprot} == ar_attr)
  else $error("axi4: ARCACHE/ARPROT differ between bursts");

  a_awid_range :
  assert property (@(posedge clk) disable iff (chk_off) awvalid |-> 32'(awid) < N_WR_IDS)
  else $error("axi4: AWID %0d is not a write channel", awid);

  a_arid_range :
  assert property (@(posedge clk) disable iff (chk_off) arvalid |-> 32'(arid) < N_RD_IDS)
  else $error("axi4: ARID %0d is not a read stream", arid);

  // ---------------------------------------------------------------- outstanding bursts
  logic [CW-1:0] rd_out;  // AR handshakes minus last R beats
  logic [CW-1:0] wr_out;  // AW handshakes minus B handshakes

  always_ff @(posedge clk) begin
    if (rst) begin
      rd_out <= '0;
      wr_out <= '0;
    end else begin
      rd_out <= rd_out + CW'(ar_hs) - CW'(r_hs && rlast);
      wr_out <= wr_out + CW'(aw_hs) - CW'(b_hs);
    end
  end

  a_rd_limit :
  assert property (@(posedge clk) disable iff (chk_off) rd_out <= CW'(MAX_RD))
  else $error("axi4: %0d read bursts outstanding, limit %0d", rd_out, MAX_RD);

  a_wr_limit :
  assert property (@(posedge clk) disable iff (chk_off) wr_out <= CW'(MAX_WR))
  else $error("axi4: %0d write bursts outstanding, limit %0d", wr_out, MAX_WR);

  // ---------------------------------------------------------------- beat accounting
  // Procedural bookkeeping with immediate assertions: per-ID lists of read burst lengths, the
  // AW burst lengths waiting for W beats, W bursts that ran ahead of their AW, and per-ID
  // counts of write bursts whose data are complete and wait for B. Blocking assignments: the
  // queues are test-bench bookkeeping, read and written in one ordered pass per clock edge.
  /* verilator lint_off BLKSEQ */
  int unsigned rd_len_q[N_IDS][$];
  int unsigned rd_beat[N_IDS];
  int unsigned aw_len_q[$];
  int unsigned w_ahead_q[$];
  int unsigned w_beat;
  int unsigned aw_id_q[$];
  int unsigned w_done[N_IDS];
  int unsigned aw_seen[N_IDS];

  // The burst scoreboard stays empty until the checks start.
  always @(posedge clk) begin
    if (chk_off) begin
      for (int i = 0; i < N_IDS; i++) begin
        rd_len_q[i].delete();
        rd_beat[i] = 0;
        w_done[i]  = 0;
        aw_seen[i] = 0;
      end
      aw_len_q.delete();
      w_ahead_q.delete();
      aw_id_q.delete();
      w_beat = 0;
    end else begin
      if (ar_hs) rd_len_q[arid].push_back(int'(arlen) + 1);
      if (r_hs) begin
        if (rd_len_q[rid].size() == 0) begin
          a_r_no_ar :
          assert (0)
          else $error("axi4: R beat for ID %0d without an outstanding AR", rid);
        end else begin
          rd_beat[rid]++;
          a_rlast :
          assert (rlast == (rd_beat[rid] == rd_len_q[rid][0]))
          else
            $error(
                "axi4: RLAST=%0b on beat %0d of a %0d-beat burst, ID %0d",
                rlast,
                rd_beat[rid],
                rd_len_q[rid][0],
                rid
            );
          if (rlast || rd_beat[rid] == rd_len_q[rid][0]) begin
            void'(rd_len_q[rid].pop_front());
            rd_beat[rid] = 0;
          end
        end
      end
      if (aw_hs) begin
        aw_seen[awid]++;
        if (w_ahead_q.size() > 0) begin
          a_wlast_ahead :
          assert (w_ahead_q[0] == int'(awlen) + 1)
          else
            $error(
                "axi4: W burst of %0d beats ran ahead of an AW of %0d beats",
                w_ahead_q[0],
                int'(awlen) + 1
            );
          void'(w_ahead_q.pop_front());
          w_done[awid]++;
        end else begin
          aw_len_q.push_back(int'(awlen) + 1);
          aw_id_q.push_back(int'(awid));
        end
      end
      if (w_hs) begin
        w_beat++;
        if (aw_len_q.size() > 0) begin
          a_wlast :
          assert (wlast == (w_beat == aw_len_q[0]))
          else
            $error(
                "axi4: WLAST=%0b on beat %0d of a %0d-beat AW burst", wlast, w_beat, aw_len_q[0]
            );
          if (wlast || w_beat == aw_len_q[0]) begin
            w_done[aw_id_q[0]]++;
            void'(aw_len_q.pop_front());
            void'(aw_id_q.pop_front());
            w_beat = 0;
          end
        end else if (wlast) begin
          w_ahead_q.push_back(w_beat);
          w_beat = 0;
        end
      end
      if (b_hs) begin
        a_b_after_w :
        assert (w_done[bid] > 0 && aw_seen[bid] > 0)
        else $error("axi4: B for ID %0d before its burst's AW and last W beat", bid);
        if (w_done[bid] > 0) w_done[bid]--;
        if (aw_seen[bid] > 0) aw_seen[bid]--;
      end
    end
  end
  /* verilator lint_on BLKSEQ */
endmodule
