// Classes and harness hooks shared by the performance monitors.
package iny_perf_pkg;
  import iny_pkg::*;
  import iny_tag_pkg::*;

  // HARNESS HOOKS
  // The harness opens the measurement window and keeps the totals each monitor hands over when it closes.
  import "DPI-C" function bit iny_perf_window();
  import "DPI-C" function void iny_perf_put(
    input string name,
    input int    index,
    input longint value
  );

  // S0 SLOTS
  // What a bank's S0 did in one cycle. A port lane that finds its bank issuing something else is charged
  // with the same class.
  typedef enum int unsigned {
    SLOT_READ,
    SLOT_OWN,
    SLOT_WEAK,
    SLOT_STRONG,
    SLOT_FLUSH,
    SLOT_REPLAY_READ,
    SLOT_REPLAY_OWN,
    SLOT_REPLAY_WEAK,
    SLOT_REPLAY_STRONG,
    SLOT_REPLAY_FLUSH,
    SLOT_INSTALL,
    SLOT_SNOOP,
    SLOT_SNOOP_REPLAY,
    SLOT_MAINT,
    SLOT_IDLE,
    SLOT_HELD_TAG_HALF,
    SLOT_HELD_CREDIT,
    SLOT_HELD_REPLAY_ROOM,
    SLOT_HELD_WRITE,
    SLOT_HELD_FLUSH,
    SLOT_HELD_OTHER,
    NumSlots
  } slot_e;

  // READ SIDE OF A PORT
  typedef enum int unsigned {
    READ_TAKEN,        // a read lane of the port entered S0
    READ_BUSY,         // lane ready to go, its bank issued something else
    READ_TAG_HALF,
    READ_CREDIT,
    READ_REPLAY_ROOM,
    READ_FLUSH,
    READ_LANE_FILL,    // lanes empty, the walker pushes this cycle
    READ_ROB_FULL,     // lanes empty, the walker has no reorder slot
    READ_AR_REFUSED,   // nothing walked, AR valid and not ready
    READ_AR_START,     // nothing walked, AR accepted this cycle
    READ_NO_AR,        // nothing walked, no AR offered
    NumReadClasses
  } read_class_e;

  // R SIDE OF A PORT
  typedef enum int unsigned {
    RET_BEAT,         // a line left on R
    RET_LINE_OTHERS,  // the burst on R waits for a later line while another ID has its first line
    RET_LINE,         // the burst on R waits for a later line, no other ID ready
    RET_OUTPUT,       // the line is there, the R output stage is full
    RET_START,        // a burst is picked
    RET_NOT_FILLED,   // reads held, no ID has its first line
    RET_EMPTY,        // no read held
    NumReturnClasses
  } return_class_e;

  // REPLAY ENTRIES
  // The wait kinds of the tag package, then the entries in flight and the weak writes among the write waits.
  localparam int unsigned ReplayInflight = 9;
  localparam int unsigned ReplayWeakWait = 10;
  localparam int unsigned NumReplayClasses = 11;

  function automatic slot_e port_slot(lop_kind_e kind, logic replay);
    slot_e slot;
    unique case (kind)
      LOP_READ: slot = replay ? SLOT_REPLAY_READ : SLOT_READ;
      LOP_WR_OWN: slot = replay ? SLOT_REPLAY_OWN : SLOT_OWN;
      LOP_WR_WEAK: slot = replay ? SLOT_REPLAY_WEAK : SLOT_WEAK;
      LOP_WR_STRONG: slot = replay ? SLOT_REPLAY_STRONG : SLOT_STRONG;
      default: slot = replay ? SLOT_REPLAY_FLUSH : SLOT_FLUSH;
    endcase
    return slot;
  endfunction

  function automatic slot_e issued_slot(op_src_e src, logic replay, lop_kind_e kind);
    slot_e slot;
    unique case (src)
      SRC_PORT: slot = port_slot(kind, replay);
      SRC_INSTALL: slot = SLOT_INSTALL;
      SRC_SNOOP: slot = replay ? SLOT_SNOOP_REPLAY : SLOT_SNOOP;
      default: slot = SLOT_MAINT;
    endcase
    return slot;
  endfunction

endpackage
