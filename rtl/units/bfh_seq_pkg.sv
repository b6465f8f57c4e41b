// Stage enumerations of the sequencing pipeline, shared by its modules.
package bfh_seq_pkg;

  typedef enum logic [2:0] {
    SRC_FOLLOW,
    SRC_DEFER,
    SRC_PARK,
    SRC_A,
    SRC_B,
    SRC_GAP,
    SRC_FLUSH,
    SRC_EXHAUST
  } src_e;

  localparam int unsigned Sources = 8;

  // Cycles a verdict that can be granted may wait for its slot
  localparam int unsigned VerdictWait = 16;

  // Each line's park has an entry for every packet slot of its verdict
  // buffer, named by the slot. Both lines' entries are indexed with the line
  // in the top bit.
  function automatic int unsigned park_entry_bits(input int unsigned hold_packets);
    return $clog2(2 * hold_packets);
  endfunction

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
    EV_FOLLOW,
    EV_DEFER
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

  // Drops that no release can turn into another outcome
  function automatic logic counter_only(input class_e cls);
    return cls inside {CLS_FAIL, CLS_HOLDOFF, CLS_STALE, CLS_LATE};
  endfunction

  // Follow-up steps of a release that needs more than one list operation
  typedef enum logic [1:0] {
    FOLLOW_RUN,     // detach up to a given packet
    FOLLOW_DETACH,  // detach up to the gap 'gap', or the whole chain
    FOLLOW_LOSS,    // loss marker for the lowest gap 'gap', then free it
    FOLLOW_RESET    // session reset marker
  } follow_e;

endpackage
