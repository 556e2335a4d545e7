// Small build: leaf or SmartNIC
package gbl_cfg_pkg;

  // VRFs and ports
  localparam int unsigned VrfCount = 64;
  localparam int unsigned PortCount = 64;

  // Trie geometry
  localparam int unsigned Stride = 6;
  localparam int unsigned V4AddrWidth = 32;
  localparam int unsigned V6AddrWidth = 64;
  localparam int unsigned V4Levels = 6;
  localparam int unsigned V6Levels = 11;

  // Node bank rows per level, level 0 being the root table
  localparam int unsigned Levels = 11;
  localparam int unsigned NodeRows[Levels] = '{
      128, 2048, 4096, 6144, 8192, 2048, 2048, 4096, 4096, 2048, 2048
  };
  localparam int unsigned NodePtrWidth = 15;
  localparam int unsigned ResultWords = 6144;
  localparam int unsigned ResultPtrWidth = 16;
  localparam int unsigned ResultLanes = 8;
  localparam int unsigned NodeLanes = 8;

  // Long-prefix unit
  localparam int unsigned HostSets = 512;
  localparam int unsigned TernaryEntries = 32;

  // Next hops and groups
  localparam int unsigned NexthopCount = 8192;
  localparam int unsigned UnderlayGroups = 512;
  localparam int unsigned UnderlayBuckets = 16384;
  localparam int unsigned OverlayGroups = 128;
  localparam int unsigned OverlayBuckets = 2048;
  localparam int unsigned MemberCount = 64;
  localparam int unsigned GroupLog2Min = 4;
  localparam int unsigned GroupLog2Max = 12;

endpackage
