// ers_dm_wr_resp: write-response tracking of the write engine.
// Every burst that leaves a channel is tracked in that channel's FIFO in AW order: an issued
// burst waits for its B response (BID = channel; AXI returns the B responses of one ID in
// order), a marker of a dropped command needs none. BREADY is always high: each B finds its
// response FIFO entry. One tracked entry completes per cycle (round robin over the channels);
// the last burst of a command pulses wrdone with the worst BRESP of the command's bursts; a
// data or status burst with an error response also pulses err at once, for its job slot, and
// gives the same pulse (channel, slot, response) to the queue manager on wrdone's error fields.
// Parity: a completion burst (one per command) with a beat that failed its buffer's parity
// check is answered as SLVERR at least: par_push/par_fail give each completion burst's flag
// in W order, with its last beat, before its B can arrive; its B takes the flag.
// Latency: wrdone and err one cycle after the completing entry, at least two after its B
// handshake.
module ers_dm_wr_resp #(
    parameter int MAX_WR = 8,  // writes outstanding
    localparam int N_C = ers_pkg::N_WR_CHANS,
    localparam int TRK_DEPTH = MAX_WR + 2,
    localparam int TRK_W = 2 + ers_pkg::JOB_W
) (
    input logic clk,
    input logic rst,
    // tracked entries, at most one per cycle
    input logic push,
    input logic [ers_pkg::WCHAN_W-1:0] push_chan,
    input logic push_needs_b,  // 0: marker of a dropped command
    input logic push_cmd_last,
    input logic [ers_pkg::JOB_W-1:0] push_slot,
    output logic [N_C-1:0] trk_space,  // the channel's tracker has room
    // AXI4 B channel
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    input logic [ers_pkg::AXI_ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    // command completions and write errors (queue manager)
    ers_wrdone_if.src wrdone,
    // a data or status burst answered SLVERR or DECERR (registered pulse, its job slot; the
    // same pulse as wrdone.err)
    output logic err_valid,
    output logic [ers_pkg::JOB_W-1:0] err_slot,
    // completion bursts' parity flags, in W order (the last beat of each)
    input logic par_push,
    input logic par_fail  // with par_push: a beat of the burst failed its parity check
);
  import ers_pkg::*;

  logic [N_C-1:0] t_valid;
  logic [N_C-1:0] t_pop;
  logic [TRK_W-1:0] t_data[N_C];
  logic [N_C-1:0] r_valid;
  logic [N_C-1:0] r_pop;
  logic [1:0] r_data[N_C];
  logic [N_C-1:0] b_push;
  logic [N_C-1:0] creq;
  logic [N_C-1:0] cgrant;
  logic [WCHAN_W-1:0] cg;
  logic [1:0] acc_q[N_C];  // worst BRESP of the command's completed bursts
  logic [1:0] b_resp[N_C];  // response taken for the channel's B
  logic par_head;  // the oldest completion burst without B failed its parity check
  logic par_valid_unused;  // never empty at a completion B (bound checker)
  logic par_space_unused;  // never full: one entry per completion burst written, B pending
  logic [$clog2(MAX_WR+1)-1:0] par_count_unused;

  always_ff @(posedge clk) begin
    if (rst) m_axi_bready <= 1'b0;
    else m_axi_bready <= 1'b1;
  end

  function automatic logic [1:0] worst(input logic [1:0] a, input logic [1:0] b);
    return (a > b) ? a : b;
  endfunction

  for (genvar c = 0; c < N_C; c++) begin : g_chan
    logic t_needs_b;
    logic [$clog2(TRK_DEPTH+1)-1:0] t_count_unused;
    logic [$clog2(MAX_WR+1)-1:0] r_count_unused;
    logic r_space_unused;  // never full: one entry per issued burst, at most MAX_WR

    ers_fifo #(
        .W    (TRK_W),
        .DEPTH(TRK_DEPTH)
    ) u_trk (
        .clk     (clk),
        .rst     (rst),
        .wr_valid(push && (push_chan == WCHAN_W'(c))),
        .wr_ready(trk_space[c]),
        .wr_data ({push_needs_b, push_cmd_last, push_slot}),
        .rd_valid(t_valid[c]),
        .rd_ready(t_pop[c]),
        .rd_data (t_data[c]),
        .count   (t_count_unused)
    );

    assign b_push[c] = m_axi_bvalid && m_axi_bready && (m_axi_bid == AXI_ID_W'(c));

    ers_fifo #(
        .W    (2),
        .DEPTH(MAX_WR)
    ) u_resp (
        .clk     (clk),
        .rst     (rst),
        .wr_valid(b_push[c]),
        .wr_ready(r_space_unused),
        .wr_data (b_resp[c]),
        .rd_valid(r_valid[c]),
        .rd_ready(r_pop[c]),
        .rd_data (r_data[c]),
        .count   (r_count_unused)
    );

    assign t_needs_b = t_data[c][TRK_W-1];
    assign creq[c]   = t_valid[c] && (!t_needs_b || r_valid[c]);
    assign t_pop[c]  = cgrant[c];
    assign r_pop[c]  = cgrant[c] && t_needs_b;
  end

  // Completion bursts' parity flags: one entry per burst whose W beats have all been read, in W
  // order, which is AW order and so B order on the channel's ID.
  ers_fifo #(
      .W    (1),
      .DEPTH(MAX_WR)
  ) u_par (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(par_push),
      .wr_ready(par_space_unused),
      .wr_data (par_fail),
      .rd_valid(par_valid_unused),
      .rd_ready(b_push[WC_CPL]),
      .rd_data (par_head),
      .count   (par_count_unused)
  );

  always_comb begin
    for (int c = 0; c < N_C; c++) b_resp[c] = m_axi_bresp;
    if (par_head) b_resp[WC_CPL] = worst(m_axi_bresp, AXI_RESP_SLVERR);
  end

  ers_rr_arb #(
      .N(N_C)
  ) u_cpl_arb (
      .clk   (clk),
      .rst   (rst),
      .req   (creq),
      .accept(1'b1),
      .grant (cgrant)
  );

  always_comb begin
    cg = '0;
    for (int c = 0; c < N_C; c++) begin
      if (cgrant[c]) cg = WCHAN_W'(c);
    end
  end

  logic g_needs_b;
  logic g_cmd_last;
  logic [JOB_W-1:0] g_slot;
  logic [1:0] g_resp;
  logic cgo;

  assign cgo = (cgrant != '0);
  assign {g_needs_b, g_cmd_last, g_slot} = t_data[cg];
  assign g_resp = worst(acc_q[cg], g_needs_b ? r_data[cg] : AXI_RESP_OKAY);

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int c = 0; c < N_C; c++) acc_q[c] <= AXI_RESP_OKAY;
      wrdone.valid <= 1'b0;
    end else begin
      if (cgo) acc_q[cg] <= g_cmd_last ? AXI_RESP_OKAY : g_resp;
      wrdone.valid <= cgo && g_cmd_last;
    end
  end

  // Error of a job's data or status burst, before its command's wrdone: the channels stop the
  // job's remaining bursts at once. Completion entries are not jobs' traffic.
  always_ff @(posedge clk) begin
    if (rst) begin
      err_valid <= 1'b0;
    end else begin
      err_valid <= cgo && g_needs_b && r_data[cg][1] && (cg != WCHAN_W'(WC_CPL));
    end
  end

  always_ff @(posedge clk) begin
    if (cgo) begin
      err_slot <= g_slot;
      wrdone.err_chan <= wr_chan_e'(cg);
      wrdone.err_resp <= r_data[cg];
    end
  end

  assign wrdone.err      = err_valid;
  assign wrdone.err_slot = err_slot;

  always_ff @(posedge clk) begin
    if (cgo && g_cmd_last) begin
      wrdone.chan <= wr_chan_e'(cg);
      wrdone.slot <= g_slot;
      wrdone.resp <= g_resp;
    end
  end
endmodule
