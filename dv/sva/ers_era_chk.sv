// ers_era_chk: properties of the erasure unit, bound into every ers_era instance.
// Handshakes: in.ready and synd.ready known; syndromes arrive in the order of the codewords'
// last beats and find their codeword summary queued; results leave in the same order.
// Occupancy: root buffer claims within its size and reads within what was written; summary
// queues never pushed when full nor popped when empty; the Gamma hold register is loaded only
// when free or freed in that cycle, released only when full, and full when the engine starts;
// the output register is loaded only when free or read in that cycle, from one source at a
// time. Result: gamma[0] = 1 and, without overflow, n_era <= 2*T_MAX.
module ers_era_chk
  import ers_pkg::*;
#(
    parameter int T_MAX = 16,
    parameter int NRB = 80,
    parameter int CLM_W = 7,
    parameter int AV_W = 7,
    parameter int RD_W = 2
) (
    input logic                clk,
    input logic                rst,
    // handshakes
    input logic                in_valid,
    input logic                in_ready,
    input logic                in_eof,
    input cw_ctx_t             in_ctx,
    input logic                synd_valid,
    input logic                synd_ready,
    input cw_ctx_t             synd_ctx,
    input logic                out_valid,
    input logic                out_ready,
    input cw_ctx_t             out_ctx,
    input sym_t                out_gamma0,
    input logic    [CNT_W-1:0] out_n_era,
    input logic                out_overflow,
    // root buffer
    input logic    [CLM_W-1:0] claim,
    input logic    [ AV_W-1:0] avail,
    input logic    [ RD_W-1:0] rb_rd_n,
    // summary queues
    input logic                mq_push,
    input logic                mq_wr_ready,
    input logic                mq_valid,
    input logic                mq_pop,
    input logic                bq_push,
    input logic                bq_wr_ready,
    input logic                bq_valid,
    input logic                bq_pop,
    // Gamma hold register and engine
    input logic                gh_valid,
    input logic                gh_load,
    input logic                gh_release,
    input logic                mod_ld,
    // output register
    input logic                mod_out,
    input logic                byp_sin,
    input logic                byp_syn
);
  localparam int ORD_DEPTH = 8;  // codewords between the last input beat and the output
  localparam int ORD_AW = $clog2(ORD_DEPTH);

  // Order references: contexts of accepted last beats, and of accepted syndromes.
  cw_ctx_t                    eof_q    [ORD_DEPTH];
  cw_ctx_t                    syn_q    [ORD_DEPTH];
  logic    [     ORD_AW-1:0 ] eof_wp;
  logic    [     ORD_AW-1:0 ] eof_rp;
  logic    [     ORD_AW-1:0 ] syn_wp;
  logic    [     ORD_AW-1:0 ] syn_rp;
  logic                       in_eof_fire;
  logic                       synd_fire;
  logic                       out_fire;

  // Checks run once a reset has been applied and released: before it the state is arbitrary.
  logic rst_seen;
  logic armed;
  initial rst_seen = 1'b0;
  always @(posedge clk) if (rst) rst_seen <= 1'b1;
  assign armed = rst_seen && !rst;

  assign in_eof_fire = in_valid && in_ready && in_eof;
  assign synd_fire   = synd_valid && synd_ready;
  assign out_fire    = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      eof_wp <= '0;
      eof_rp <= '0;
      syn_wp <= '0;
      syn_rp <= '0;
    end else begin
      if (in_eof_fire) begin
        eof_q[eof_wp] <= in_ctx;
        eof_wp        <= eof_wp + ORD_AW'(1);
      end
      if (synd_fire) begin
        eof_rp        <= eof_rp + ORD_AW'(1);
        syn_q[syn_wp] <= synd_ctx;
        syn_wp        <= syn_wp + ORD_AW'(1);
      end
      if (out_fire) syn_rp <= syn_rp + ORD_AW'(1);
    end
  end

  a_in_ready_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(in_ready))
  else $error("ers_era: in.ready is X");

  a_synd_ready_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(synd_ready))
  else $error("ers_era: synd.ready is X");

  a_synd_order :
  assert property (@(posedge clk) disable iff (!armed) synd_fire |-> eof_wp != eof_rp &&
                   synd_ctx == eof_q[eof_rp])
  else $error("ers_era: syndromes out of codeword order");

  a_synd_has_summary :
  assert property (@(posedge clk) disable iff (!armed) synd_fire |-> mq_valid)
  else $error("ers_era: syndromes before the codeword's summary");

  a_out_order :
  assert property (@(posedge clk) disable iff (!armed) out_fire |-> syn_wp != syn_rp &&
                   out_ctx == syn_q[syn_rp])
  else $error("ers_era: result out of codeword order");

  a_claim_range :
  assert property (@(posedge clk) disable iff (!armed) claim <= CLM_W'(NRB))
  else $error("ers_era: root buffer claims exceed its size");

  a_read_written :
  assert property (@(posedge clk) disable iff (!armed) AV_W'(rb_rd_n) <= avail)
  else $error("ers_era: root buffer read past the written entries");

  a_mq_push_room :
  assert property (@(posedge clk) disable iff (!armed) mq_push |-> mq_wr_ready)
  else $error("ers_era: summary queue pushed when full");

  a_bq_push_room :
  assert property (@(posedge clk) disable iff (!armed) bq_push |-> bq_wr_ready)
  else $error("ers_era: build queue pushed when full");

  a_mq_pop_valid :
  assert property (@(posedge clk) disable iff (!armed) mq_pop |-> mq_valid)
  else $error("ers_era: summary queue popped when empty");

  a_bq_pop_valid :
  assert property (@(posedge clk) disable iff (!armed) bq_pop |-> bq_valid)
  else $error("ers_era: build queue popped when empty");

  a_gh_load_free :
  assert property (@(posedge clk) disable iff (!armed) gh_load |-> !gh_valid || gh_release)
  else $error("ers_era: Gamma hold register overwritten");

  a_gh_release_full :
  assert property (@(posedge clk) disable iff (!armed) gh_release |-> gh_valid)
  else $error("ers_era: empty Gamma hold register released");

  a_ld_gamma :
  assert property (@(posedge clk) disable iff (!armed) mod_ld |-> gh_valid)
  else $error("ers_era: modified-syndrome engine started without Gamma");

  a_out_one_source :
  assert property (@(posedge clk) disable iff (!armed) $onehot0({mod_out, byp_sin, byp_syn}))
  else $error("ers_era: two sources load the output register");

  a_out_free :
  assert property (@(posedge clk) disable iff (!armed) (mod_out || byp_sin || byp_syn) |->
                   !out_valid || out_ready)
  else $error("ers_era: output register overwritten before it was read");

  a_out_held :
  assert property (@(posedge clk) disable iff (!armed) out_valid && !out_ready |=> out_valid)
  else $error("ers_era: output dropped before it was read");

  a_gamma0 :
  assert property (@(posedge clk) disable iff (!armed) out_valid |-> out_gamma0 == sym_t'(1))
  else $error("ers_era: gamma[0] is not 1");

  a_n_era_range :
  assert property (@(posedge clk) disable iff (!armed) out_valid && !out_overflow |->
                   out_n_era <= CNT_W'(2 * T_MAX))
  else $error("ers_era: n_era above 2*T_MAX without overflow");
endmodule
