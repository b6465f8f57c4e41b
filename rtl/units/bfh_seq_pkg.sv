// Stage enumerations of the sequencing pipeline, shared by its modules.
package bfh_seq_pkg;

  typedef enum logic [2:0] {
    SRC_FOLLOW,
    SRC_PARK_A,
    SRC_PARK_B,
    SRC_A,
    SRC_B,
    SRC_GAP,
    SRC_FLUSH,
    SRC_EXHAUST
  } src_e;

  localparam int unsigned Sources = 8;

  // Wrap-safe deadline compare, true from the deadline on
  function automatic logic reached(input logic [bfh_pkg::DeadlineW-1:0] time_now,
                                   input logic [bfh_pkg::DeadlineW-1:0] deadline);
    logic [bfh_pkg::DeadlineW-1:0] diff;
    diff = time_now - deadline;
    return !diff[bfh_pkg::DeadlineW-1];
  endfunction

  typedef enum logic [2:0] {
    EV_VERDICT,
    EV_GAP,
    EV_FLUSH,
    EV_EXHAUST,
    EV_FOLLOW
  } event_e;

  typedef enum logic [3:0] {
    CLS_FAIL,
    CLS_HOLDOFF,
    CLS_SYNC,
    CLS_LATE,
    CLS_IN_ORDER,
    CLS_INSIDE,
    CLS_AHEAD,
    CLS_STALE,
    CLS_RESET,
    CLS_DROP
  } class_e;

  // Follow-up steps of a release that needs more than one list operation
  typedef enum logic [1:0] {
    FOLLOW_RUN,     // detach up to a given packet
    FOLLOW_DETACH,  // detach up to the gap 'gap', or the whole chain
    FOLLOW_LOSS,    // loss marker for the lowest gap 'gap', then free it
    FOLLOW_RESET    // session reset marker
  } follow_e;

endpackage
