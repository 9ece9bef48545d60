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

  // BCR history: one mark bit per BC in words of 64 BCs, each word with the BCID of its first BC
  localparam int unsigned HistoryWidth = TsWidth;
  localparam int unsigned HistoryOffsetWidth = 6;
  localparam int unsigned HistoryBlockBcs = 1 << HistoryOffsetWidth;
  localparam int unsigned HistoryBlockWidth = HistoryWidth - HistoryOffsetWidth;
  localparam int unsigned HistoryBlocks = 1 << HistoryBlockWidth;

  typedef struct packed {
    logic [BcidWidth-1:0]       first_bcid;
    logic [HistoryBlockBcs-1:0] marks;
  } history_block_t;

  // Internal trigger of the stream for the BC just ended; a frame's first window gets its tag
  // and acceptance later, from the tag search
  typedef struct packed {
    logic                valid;
    logic                first;
    logic                accepted;
    logic [TagWidth-1:0] tag;
  } stream_trig_t;

  // Outcome of the tag search of a frame
  typedef struct packed {
    logic                valid;
    logic                found;
    logic [TagWidth-1:0] tag;
  } frame_take_t;

  // Register writes that act on the latency and frame length in force
  typedef struct packed {
    logic                      latency_write;
    logic                      entry_write;
    logic [LatencyWidth-1:0]   latency;
    logic [FrameCodeWidth-1:0] frame_code;
  } stream_write_t;

endpackage
