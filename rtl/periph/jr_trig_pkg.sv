// Trigger unit definitions

package jr_trig_pkg;

  import jr_pkg::*;

  // BC counter of the periphery; wide enough that a pending tag can age past TAG_TIMEOUT
  localparam int unsigned BcCountWidth = 17;

  // Trigger positions in a frame
  localparam int unsigned FramePositions = 4;

  // Read queue places
  localparam int unsigned ReadQueueDepth = ReadQueueOwnerPlaces + ReadQueueOtherPlaces;

  typedef enum logic [1:0] {
    TAG_FREE    = 2'd0,
    TAG_PENDING = 2'd1,
    TAG_READING = 2'd2
  } tag_state_e;

  // One read in the queue
  typedef struct packed {
    logic                owner;
    logic                discard;
    logic [TagWidth-1:0] tag;
  } read_entry_t;

  // One trigger position as decided by the tag table
  typedef struct packed {
    logic                valid;
    logic                accepted;
    logic [TagWidth-1:0] tag;
  } trig_position_t;

endpackage
