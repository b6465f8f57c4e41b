// Reduced configurations of the units that are too large to lay out whole.
package bfh_layout_pkg;

  // The records keep the widths of the full build, so their channel and index
  // fields have high bits that these sizes leave unused. The layout tops clear
  // them on their inputs. Synthesis still warns of reads past the end of the
  // smaller arrays, which no input can now reach.

  localparam bfh_pkg::bfh_cfg_t SeqArbCfg = '{
      Channels: 8,
      SeqWidth: 64,
      GapEntries: 64,
      ReqSlots: 16,
      FlowEntries: 64,
      Cells: 2048,
      WindowMax: 32768,
      HoldBeats: 256,
      HoldPackets: 64,
      Encrypted: 1
  };

  localparam bfh_pkg::bfh_cfg_t GapMgrCfg = '{
      Channels: 8,
      SeqWidth: 64,
      GapEntries: 16,
      ReqSlots: 16,
      FlowEntries: 64,
      Cells: 2048,
      WindowMax: 32768,
      HoldBeats: 256,
      HoldPackets: 64,
      Encrypted: 1
  };

  localparam bfh_pkg::bfh_cfg_t ReorderCfg = '{
      Channels: 4,
      SeqWidth: 64,
      GapEntries: 64,
      ReqSlots: 16,
      FlowEntries: 64,
      Cells: 512,
      WindowMax: 32768,
      HoldBeats: 256,
      HoldPackets: 64,
      Encrypted: 1
  };

  localparam bfh_pkg::bfh_cfg_t CsrCfg = '{
      Channels: 8,
      SeqWidth: 64,
      GapEntries: 64,
      ReqSlots: 16,
      FlowEntries: 16,
      Cells: 2048,
      WindowMax: 32768,
      HoldBeats: 256,
      HoldPackets: 64,
      Encrypted: 1
  };

endpackage
