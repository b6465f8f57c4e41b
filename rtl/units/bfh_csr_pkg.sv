// Register names and the access records passed between the register file's parts.
package bfh_csr_pkg;

  // REGISTER NAMES
  typedef enum logic [5:0] {
    REG_NONE,
    REG_ID,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_CHAN_ENABLE,
    REG_CHAN_FLUSH,
    REG_LOST_STATUS,
    REG_STALE_A,
    REG_STALE_B,
    REG_WINDOW,
    REG_STALE_DIST,
    REG_PEER_WAIT,
    REG_RETRY_INTERVAL,
    REG_RETRY_LIMIT,
    REG_REQ_PACING,
    REG_REPLY_TIMEOUT,
    REG_STALE_TIMEOUT,
    REG_GRACE,
    REG_HOLDOFF,
    REG_LOW_WATER,
    REG_LOCAL_MAC_HI,
    REG_LOCAL_MAC_LO,
    REG_LOCAL_IP,
    REG_LOCAL_PORT,
    REG_SERVER_MAC_HI,
    REG_SERVER_MAC_LO,
    REG_SERVER_IP,
    REG_SERVER_PORT,
    REG_REQ_VLAN,
    REG_KEY_WORD,
    REG_KEY_SALT,
    REG_KEY_CTRL,
    REG_KEY_CMD,
    REG_KEY_STATUS,
    REG_KEY_SLOT,
    REG_KEY_GRACE,
    REG_FLOW_GROUP,
    REG_FLOW_PORT,
    REG_FLOW_CHAN,
    REG_LINE_ERR,
    REG_GLOBAL,
    REG_CHAN_COUNT
  } reg_e;

  // Decoded address of a read
  typedef struct packed {
    reg_e       name;
    logic [5:0] index;    // key word, key slot channel, flow entry or counter channel
    logic [3:0] counter;  // counter index within its bank
    logic [1:0] line;
    logic       high;     // upper word of a 48-bit counter
  } target_t;

  // Register write of one cycle, name REG_NONE when there is none
  typedef struct packed {
    reg_e        name;
    logic [5:0]  index;
    logic [31:0] data;
    logic [3:0]  strobe;
  } write_t;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strobe);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strobe[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return result;
  endfunction

endpackage
