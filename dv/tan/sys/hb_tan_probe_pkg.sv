// =============================================================================
// hb_tan_probe_pkg.sv : fuse traffic and status seen around the network
// =============================================================================

package hb_tan_probe_pkg;
  localparam int LEAVES = 4;

  // ------------------------------------------------------------ leaf events
  localparam int EVENT_ABANDON   = 0;
  localparam int EVENT_NET_RESET = 1;
  localparam int EVENT_REQUEST   = 2;
  localparam int EVENT_ANSWER    = 3;

  // Cycles count edges in the numbering of the fuse box model, whose first
  // edge is 1.
  typedef struct {
    int        kind;
    int        leaf;
    bit        pulse;
    int        address;
    bit [31:0] data;
    longint    cycle;
  } hb_tan_event_t;

  hb_tan_event_t events[$];
  longint        cycle;
  int            anomalies;

  // ------------------------------------------------------- controller side
  int     reads      [LEAVES];
  int     pulses     [LEAVES];
  int     waits      [LEAVES];
  longint wait_worst [LEAVES];
  longint wait_total [LEAVES];
  longint excess     [LEAVES];  // reload allowance of the reads longer than 16 cycles
  bit     ready      [LEAVES];
  bit     irq        [LEAVES];
  longint ready_rise [LEAVES];

  // ---------------------------------------------------------- fuse box side
  // Accesses at the box port by the window they fall in, since the last clear
  int     box_reads  [LEAVES];
  int     box_pulses [LEAVES];
  int     box_outside;
  bit     box_prog;

  bit     clear_request;
endpackage
