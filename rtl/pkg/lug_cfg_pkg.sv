package lug_cfg_pkg;

  // build sets
`ifdef LUG_BUILD_SMALL
  localparam int unsigned NumPlanes = 2;
  localparam int unsigned DpW = 512;
  localparam int unsigned NumQp = 256;
  localparam int unsigned NumBlocks = 128;
  localparam int unsigned IftEntries = 1024;
  localparam int unsigned MsgEntries = 1152;
  localparam int unsigned ImmRecords = 512;
  localparam int unsigned PbufBytes = 65536;
  localparam int unsigned ReadTags = 128;
  localparam int unsigned NumCq = 64;
  localparam int unsigned NumPeers = 32;
  localparam bit BuildSmall = 1'b1;
`else
  localparam int unsigned NumPlanes = 4;
  localparam int unsigned DpW = 1024;
  localparam int unsigned NumQp = 4096;
  localparam int unsigned NumBlocks = 512;
  localparam int unsigned IftEntries = 4096;
  localparam int unsigned MsgEntries = 4608;
  localparam int unsigned ImmRecords = 2048;
  localparam int unsigned PbufBytes = 65536;
  localparam int unsigned ReadTags = 256;
  localparam int unsigned NumCq = 1024;
  localparam int unsigned NumPeers = 256;
  localparam bit BuildSmall = 1'b0;
`endif

  // shared by both builds
  localparam int unsigned NumPathProfiles = 32;
  localparam int unsigned PathsPerProfile = 64;
  localparam int unsigned NumCcProfiles = 16;
  localparam int unsigned MaxMprBlocks = 16;
  localparam int unsigned BlockPsns = 64;
  localparam int unsigned MinMtu = 1024;
  localparam int unsigned MaxMtu = 4096;

  // plane and datapath widths
  localparam int unsigned PlaneW = 256;
  localparam int unsigned PlaneBytes = PlaneW / 8;
  localparam int unsigned PlaneKeepW = PlaneBytes;
  localparam int unsigned DpBytes = DpW / 8;
  localparam int unsigned DpByteW = $clog2(DpBytes);
  localparam int unsigned PbufLines = PbufBytes / DpBytes;
  localparam int unsigned CtrlFrameBytes = 128;

  // index widths
  localparam int unsigned PlaneIdxW = 2;
  localparam int unsigned QpW = $clog2(NumQp);
  localparam int unsigned BlkW = $clog2(NumBlocks);
  localparam int unsigned IftW = $clog2(IftEntries);
  localparam int unsigned IftGenW = 4;
  localparam int unsigned MsgW = $clog2(MsgEntries);
  localparam int unsigned ImmRecW = $clog2(ImmRecords);
  localparam int unsigned LineW = $clog2(PbufLines);
  localparam int unsigned LapW = 12;
  localparam int unsigned TagW = $clog2(ReadTags);
  localparam int unsigned CqW = $clog2(NumCq);
  localparam int unsigned PeerW = $clog2(NumPeers);
  localparam int unsigned PathProfW = $clog2(NumPathProfiles);
  localparam int unsigned PathW = $clog2(PathsPerProfile);
  localparam int unsigned CcProfW = $clog2(NumCcProfiles);
  localparam int unsigned WinSlotW = $clog2(MaxMprBlocks);
  localparam int unsigned MprBlkW = $clog2(MaxMprBlocks) + 1;
  localparam int unsigned BlockPsnW = $clog2(BlockPsns);

  // protocol field widths
  localparam int unsigned PsnW = 24;
  localparam int unsigned QpnW = 24;
  localparam int unsigned EvW = 16;
  localparam int unsigned TsW = 32;
  localparam int unsigned AttemptW = 4;
  localparam int unsigned ImmMsnW = 16;
  localparam int unsigned SackSeqW = 16;
  localparam int unsigned MsgLenW = 32;
  localparam int unsigned PktLenW = 13;
  localparam int unsigned DscpW = 6;

  // bus widths
  localparam int unsigned AxilAddrW = 16;
  localparam int unsigned AxilDataW = 32;
  localparam int unsigned AxiAddrW = 64;
  localparam int unsigned DescDataW = 256;
  localparam int unsigned DescIdW = 4;
  localparam int unsigned HostDataW = DpW;
  localparam int unsigned HostIdW = 8;
  localparam int unsigned CfgRowW = 512;
  localparam int unsigned CfgTableW = 8;
  localparam int unsigned CfgIndexW = 20;

endpackage
