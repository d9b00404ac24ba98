// Psum spill and reload definitions

package hn_psum_pkg;
  import hn_pkg::*;

  // Word and pass counts follow the 16-bit mapping fields
  localparam int PSUM_COUNT_W = 16;

  // Reload data slots per cluster. A stream that reads one word a cycle holds a slot from its
  // request through the request queue, the read latency, the slot write and the take, rounded up
  // to a power of two for the slot pointers.
  localparam int RELOAD_STAGES = 3;
  localparam int RELOAD_DEPTH = 2 ** $clog2(GB_READ_LATENCY + RELOAD_STAGES);
  localparam int RELOAD_PTR_W = $clog2(RELOAD_DEPTH);
  localparam int RELOAD_LEVEL_W = $clog2(RELOAD_DEPTH + 1);

  // Configuration entries, one per layer in flight
  localparam int ENTRIES = 2;

  // Layer limits shared by every stream
  typedef struct packed {
    logic layer_parity;
    hn_region_t region;
    logic [PSUM_COUNT_W-1:0] words;
    logic [PSUM_COUNT_W-1:0] word_last;
    logic [PSUM_COUNT_W-1:0] channel_passes;
    logic [PSUM_COUNT_W-1:0] spill_pass_last;
    logic [PSUM_COUNT_W-1:0] passes;
    logic usable;
  } hn_psum_layer_t;

  // Spilled pair waiting for its buffer write
  typedef struct packed {
    logic layer_parity;
    logic [WORD_W-1:0] word;
  } hn_psum_spill_entry_t;

  // Reloaded word waiting for its cluster
  typedef struct packed {
    logic layer_parity;
    logic end_marker;
    logic [WORD_W-1:0] word;
  } hn_psum_reload_entry_t;

endpackage
