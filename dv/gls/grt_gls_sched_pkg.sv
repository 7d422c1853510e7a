// Gorget-RAT scheduler netlist port widths

// Icarus cannot read grt_sched_pkg, so the widths and field positions of the flat netlist ports
// of the scalar build, at full size or at the small sizes of GRT_SCHED_SMALL, are given here.
// grt_gls_sched checks every one against grt_sched_pkg.
package grt_gls_sched_pkg;

  // Sizes
  localparam int unsigned DispatchWidth = 6;
  localparam int unsigned NumSources = 3;
  localparam int unsigned NumPorts = 8;
  localparam int unsigned NumQueues = 8;
`ifdef GRT_SCHED_SMALL
  localparam int unsigned QueueEntries = 4;
`else
  localparam int unsigned QueueEntries = 16;
`endif
  localparam int unsigned NumLoadPorts = 2;
  localparam int unsigned FillPorts = 2;
  localparam int unsigned NumDividers = 2;
  localparam int unsigned NumDomains = 2;
  localparam int unsigned WbPorts = 6;

  // Field widths
  localparam int unsigned TagBits = 8;
  localparam int unsigned DomainBits = 2;
  localparam int unsigned RobBits = 9;
  localparam int unsigned ClassBits = 4;
  localparam int unsigned SpecBits = 12;
  localparam int unsigned LoadKindBits = 2;
`ifdef GRT_SCHED_SMALL
  localparam int unsigned FillIdBits = 1;
  localparam int unsigned CountBits = 3;
`else
  localparam int unsigned FillIdBits = 3;
  localparam int unsigned CountBits = 5;
`endif

  // Class encodings used by the reset check
  localparam logic [ClassBits-1:0] ClassAlu = 4'd0;

  // Struct widths
  localparam int unsigned DestBits = 1 + DomainBits + TagBits;
  localparam int unsigned UopSourceBits = 1 + DomainBits + TagBits + 1;
  localparam int unsigned UopBits = 1 + RobBits + ClassBits + DestBits + NumSources * UopSourceBits;
  localparam int unsigned IssueSourceBits = 1 + DomainBits + TagBits;
  localparam int unsigned IssueBits = 1 + RobBits + ClassBits + DestBits + NumSources * IssueSourceBits + SpecBits;
  localparam int unsigned LoadStatusBits = 1 + LoadKindBits + FillIdBits;
  localparam int unsigned FillBits = 1 + FillIdBits;
  localparam int unsigned RobRefBits = 1 + RobBits;
  localparam int unsigned WakeupBits = 1 + TagBits;

  // Field positions, counted from the low end of a struct
  localparam int unsigned UopSourceLow = 0;
  localparam int unsigned UopDestLow = NumSources * UopSourceBits;
  localparam int unsigned UopClassLow = UopDestLow + DestBits;
  localparam int unsigned UopRobLow = UopClassLow + ClassBits;
  localparam int unsigned UopValidBit = UopBits - 1;
  localparam int unsigned IssueSpecLow = 0;
  localparam int unsigned IssueSourceLow = SpecBits;
  localparam int unsigned IssueDestLow = IssueSourceLow + NumSources * IssueSourceBits;
  localparam int unsigned IssueClassLow = IssueDestLow + DestBits;
  localparam int unsigned IssueRobLow = IssueClassLow + ClassBits;
  localparam int unsigned IssueValidBit = IssueBits - 1;
  localparam int unsigned WakeupValidBit = WakeupBits - 1;

  // Port widths
  localparam int unsigned DispatchPortBits = DispatchWidth * UopBits;
  localparam int unsigned IssuePortBits = NumPorts * IssueBits;
  localparam int unsigned StatusPortBits = NumLoadPorts * LoadStatusBits;
  localparam int unsigned FillPortBits = FillPorts * FillBits;
  localparam int unsigned NoticePortBits = NumDividers * RobRefBits;
  localparam int unsigned WakeupPortBits = NumDomains * WbPorts * WakeupBits;
  localparam int unsigned FreePortBits = NumQueues * CountBits;

endpackage
