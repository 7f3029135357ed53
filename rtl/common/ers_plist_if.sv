// ers_plist_if: the erasure position list of a rebuild job, packer to rebuild unit.
// One or more transfers per rebuild job, in dispatch order, before the job's first codeword
// leaves the packer. pos[q] is a raw 16-bit list entry (position i in the profile's numbering:
// lane l of beat b holds i = n+z-1-b*P-l), en[q] marks the entries of this transfer; entries
// come in list order, lowest q first. last marks the job's final transfer; a job with an empty
// list sends one transfer with en = 0 and last = 1. slot and prof are the job's.
// Handshake: valid/ready, payload stable while valid and not ready.
interface ers_plist_if #(
    parameter int NL = 8  // entries per transfer: AXI data width / 16
) (
    input logic clk,
    input logic rst
);
  import ers_pkg::*;

  logic valid;
  logic ready;
  logic [JOB_W-1:0] slot;
  logic [PROF_W-1:0] prof;
  logic [NL-1:0][LIST_W-1:0] pos;
  logic [NL-1:0] en;
  logic last;

  modport src(
      output valid,
      output slot,
      output prof,
      output pos,
      output en,
      output last,
      input ready
  );
  modport dst(input valid, input slot, input prof, input pos, input en, input last, output ready);
  modport mon(input valid, input slot, input prof, input pos, input en, input last, input ready);
endinterface
