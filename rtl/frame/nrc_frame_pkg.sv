// each module of the unit uses only some of these constants
/* verilator lint_off UNUSEDPARAM */
package nrc_frame_pkg;

  import nrc_pkg::*;

  // delay line between sync detection and packing, in bits
  localparam int unsigned FRAME_DELAY_BITS = 47;

  // smallest spacing of beats from the framer, in cycles
  localparam int unsigned BEAT_GAP = 8;

  localparam int unsigned FRAME_POS_W = 12;
  localparam int unsigned FILL_W = $clog2(BEAT_BITS);
  localparam int unsigned SYNC_LEN_W = 6;
  localparam int unsigned MISMATCH_W = $clog2(SYNC_W + 1);
  localparam int unsigned SINCE_W = 6;

  // start mark carried with a bit through the delay line
  typedef struct packed {
    logic start;
    logic slip;
    logic unsync;
  } frame_tag_t;

  // bit fields kept in the delay line
  typedef struct packed {
    logic bit_value;
    llr_t llr;
    logic erasure;
  } line_bit_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
