// ers_prof_if: profile table and per-profile constants, profile unit to every datapath unit,
// and the profile lock, queue manager to profile unit.
// All tables are registers indexed by profile; a profile's entries are stable while its state
// is PS_VALID and it is locked (use count > 0), which covers every codeword in flight.
// Lane constants follow the decode framing: lane l of beat b holds position i = n+z-1-b*P-l.
//   syn_scale0[p][l]  = alpha^(fcr*(n+z-1-l))   first-beat input scale of lane l (syndromes)
//   syn_step[p]       = alpha^(-fcr*P)          per-beat factor of the input scales
//   pos_top[p]        = alpha^(n+z-1)           locator X of lane 0, beat 0 (erasure unit)
//   chien_off[p][j]   = alpha^(-j*(n+z-1))      start offset of coefficient j (Chien search)
//   forney0[p][l]     = alpha^(-(fcr+n-k)*(n+z-1-l))  first-row Forney factor of lane l
//   forney_step[p]    = alpha^((fcr+n-k)*P)     per-row factor of the Forney factors
//   (errata value = forney factor * omega(X^-1) / psi_odd(X^-1), see ers_loc_if)
//   gen[p][j]         = coefficient j of g(x) = prod_{j<n-k} (x - alpha^(fcr+j)), gen[n-k] = 1
// Lock: acq_valid raises the use count of acq_prof at dispatch, rel_valid lowers rel_prof's
// at retire; both may pulse in the same cycle. No ready: the profile unit takes every pulse.
interface ers_prof_if #(
    parameter int P = 16,
    parameter int T_MAX = 16,
    parameter int N_PROFILES = 8
) (
    input logic clk,
    input logic rst
);
  import ers_pkg::*;

  prof_state_e [N_PROFILES-1:0] state;
  prof_cfg_t [N_PROFILES-1:0] cfg;
  logic [N_PROFILES-1:0][CNT_W-1:0] nk;  // n-k
  logic [N_PROFILES-1:0][4:0] pad;  // z = (-n) mod P
  logic [N_PROFILES-1:0][BEAT_W-1:0] beats;  // (n+z)/P beats of a decode codeword
  logic [N_PROFILES-1:0][BEAT_W-1:0] enc_beats;  // ceil(k/P) beats of an encode message
  logic [N_PROFILES-1:0][CWB_W-1:0] cw_bytes;  // bytes of a stored codeword (n-p symbols)
  logic [N_PROFILES-1:0][CWB_W-1:0] msg_bytes;  // bytes of an encode message (k symbols)
  logic [N_PROFILES-1:0][7:0] bmp_bytes;  // bytes of one codeword's erasure bitmap
  logic [N_PROFILES-1:0][P-1:0][SYM_W-1:0] syn_scale0;
  logic [N_PROFILES-1:0][SYM_W-1:0] syn_step;
  logic [N_PROFILES-1:0][SYM_W-1:0] pos_top;
  logic [N_PROFILES-1:0][2*T_MAX:0][SYM_W-1:0] chien_off;
  logic [N_PROFILES-1:0][P-1:0][SYM_W-1:0] forney0;
  logic [N_PROFILES-1:0][SYM_W-1:0] forney_step;
  logic [N_PROFILES-1:0][2*T_MAX:0][SYM_W-1:0] gen;

  logic acq_valid;
  logic [PROF_W-1:0] acq_prof;
  logic rel_valid;
  logic [PROF_W-1:0] rel_prof;

  modport prof(
      output state,
      output cfg,
      output nk,
      output pad,
      output beats,
      output enc_beats,
      output cw_bytes,
      output msg_bytes,
      output bmp_bytes,
      output syn_scale0,
      output syn_step,
      output pos_top,
      output chien_off,
      output forney0,
      output forney_step,
      output gen,
      input acq_valid,
      input acq_prof,
      input rel_valid,
      input rel_prof
  );
  modport user(
      input state,
      input cfg,
      input nk,
      input pad,
      input beats,
      input enc_beats,
      input cw_bytes,
      input msg_bytes,
      input bmp_bytes,
      input syn_scale0,
      input syn_step,
      input pos_top,
      input chien_off,
      input forney0,
      input forney_step,
      input gen
  );
  modport lock(output acq_valid, output acq_prof, output rel_valid, output rel_prof, input state);
endinterface
