// ers_era_pkg: definitions shared by the modules of the erasure unit: the per-codeword summaries
// that the capture stage queues for the locator build and for the modified-syndrome stage.
// No logic, no state.
package ers_era_pkg;
  import ers_pkg::*;

  // Codeword summary for the modified-syndrome stage, one per codeword in arrival order.
  typedef struct packed {
    logic [CNT_W-1:0] n_root;    // stored erasure positions: min(e, n-k); 0 bypasses the engine
    logic [CNT_W-1:0] n_era;     // erasures e, saturated at 2^CNT_W-1
    logic             overflow;  // e > n-k
    field_e           fld;
    logic [CNT_W-1:0] nk;        // n-k: modified syndromes at and above it are zero
  } era_cw_t;

  // Codeword summary for the locator build, one per codeword with n_root > 0, pushed when its
  // last position has been written into the root buffer.
  typedef struct packed {
    logic [CNT_W-1:0] n_root;
    field_e           fld;
  } era_bld_t;
endpackage
