// Event builder and encoder types

package jr_evb_pkg;

  import jr_pkg::*;

  // Event end counters
  localparam int unsigned SizeCapWidth = 12;
  localparam int unsigned EventCountWidth = 16;
  localparam int unsigned ValidBitsWidth = $clog2(PayloadBits + 1);
  localparam int unsigned WordOffsetWidth = $clog2(PayloadBits);
  localparam int unsigned CapBitsWidth = SizeCapWidth + WordOffsetWidth;

  // Coded record sizes in bits; a frame event codes any step but 0 and 1 to 9
  // as 000 and the region index, and adds the window offset
  localparam int unsigned RegionCodeBitsMax = 3 + RegionIndexWidth;
  localparam int unsigned OffsetBitsMax = BeatTsWidth;
  localparam int unsigned RegionFieldBitsMax = RegionCodeBitsMax + OffsetBitsMax;
  localparam int unsigned RegionFieldLenWidth = $clog2(RegionFieldBitsMax + 1);
  localparam int unsigned HeaderBitsMax = 1 + CoreColWidth + RegionFieldBitsMax;
  localparam int unsigned HeaderLenWidth = $clog2(HeaderBitsMax + 1);
  localparam int unsigned RowCodeBitsMax = 3 * 2;
  localparam int unsigned RowCodeLenWidth = $clog2(RowCodeBitsMax + 1);
  localparam int unsigned HalfCodeBitsMax = 2 + 2 * RowCodeBitsMax;
  localparam int unsigned HalfCodeLenWidth = $clog2(HalfCodeBitsMax + 1);
  localparam int unsigned TreeBitsMax = 2 * (RegionPixels - 1);
  localparam int unsigned TreeLenWidth = $clog2(TreeBitsMax + 1);
  localparam int unsigned TotBitsMax = RegionPixels * TotWidth;
  localparam int unsigned TotLenWidth = $clog2(TotBitsMax + 1);
  localparam int unsigned ToaBitsMax = RegionPixels * ToaWidth;
  localparam int unsigned RecordBitsMax = HeaderBitsMax + TreeBitsMax + TotBitsMax + ToaBitsMax;
  localparam int unsigned RecordLenWidth = $clog2(RecordBitsMax + 1);

  // The packer takes at most this many record bits per step, so a longer record takes two
  localparam int unsigned PackPartBitsMax = HeaderBitsMax + TreeBitsMax + TotBitsMax;
  localparam int unsigned PackPartLenWidth = $clog2(PackPartBitsMax + 1);

  // A clustered item holds at most 19 hits in each pixel column of its own region column and
  // 15 in each of the other, so a loss report can count up to 136 hits
  localparam int unsigned ClusterItemHitsMax = 136;
  localparam int unsigned LossReportWidth = $clog2(ClusterItemHitsMax + 1);

  // Packer holds at most one partial word plus one record
  localparam int unsigned PackBits = 2 * PayloadBits;
  localparam int unsigned CombinedBits = PayloadBits + PackBits;
  localparam int unsigned PackFillWidth = $clog2(PackBits);

  // Beat as held in a column FIFO; its tag is checked on the write, and the beat that completes
  // its entry is marked there, so that the builder needs no hit count behind the column mux
  typedef struct packed {
    logic                                 last;
    logic                                 empty;
    logic                                 entry_last;
    logic [BeatIndexWidth-1:0]            index;
    slot_layout_t                         layout;
    logic [BeatTsWidth-1:0]               ts;
    logic [RegionIndexWidth-1:0]          region;
    logic [RegionPixels-1:0]              hitmap;
    logic [SlotsPerRow-1:0][TotWidth-1:0] slots;
  } evb_beat_t;

  typedef enum logic [1:0] {
    ITEM_START  = 2'd0,
    ITEM_RECORD = 2'd1,
    ITEM_END    = 2'd2
  } evb_item_kind_e;

  // Event fields carried by the start and end items
  typedef struct packed {
    logic [TagWidth-1:0]       tag;
    logic [BcidWidth-1:0]      bcid;
    logic                      busy;
    logic                      tag_unknown;
    logic                      matrix_reset;
    logic                      tot_present;
    logic                      toa_present;
    logic                      stream;
    logic [FrameCodeWidth-1:0] frame_code;
    logic                      clustered;
    logic                      silent;
    logic                      free_tag;
  } evb_event_t;

  // One region record: the slot rows of its beats in order, which hold the ToT fields of
  // its hits in pixel order and then their ToA fields, as its layout says
  typedef struct packed {
    logic [CoreColWidth-1:0]                column;
    logic                                   column_last;
    logic [RegionIndexWidth-1:0]            region;
    logic [BeatTsWidth-1:0]                 offset;
    logic [RegionPixels-1:0]                hitmap;
    slot_layout_t                           layout;
    logic [EntrySlotsMax-1:0][TotWidth-1:0] slots;
  } evb_record_t;

  typedef struct packed {
    evb_item_kind_e          kind;
    evb_event_t              info;
    logic [SizeCapWidth-1:0] size_cap;
    evb_record_t             record;
  } evb_item_t;

  // Event start block payload
  typedef struct packed {
    logic [26:0]               unused_high;
    logic                      clustered;
    logic                      toa_present;
    logic [FrameCodeWidth-1:0] frame_code;
    logic                      stream;
    logic                      tot_present;
    logic                      matrix_reset;
    logic                      tag_unknown;
    logic                      busy;
    logic [BcidWidth-1:0]      bcid;
    logic [1:0]                unused_tag;
    logic [TagWidth-1:0]       tag;
    logic [7:0]                block_type;
  } evb_start_payload_t;

  // Event end block payload
  typedef struct packed {
    logic [3:0]                 unused_high;
    logic [EventCountWidth-1:0] blocks;
    logic                       unused_flag;
    logic                       tag_unknown;
    logic                       matrix_reset;
    logic                       truncated;
    logic                       unused_valid;
    logic [ValidBitsWidth-1:0]  valid_bits;
    logic [EventCountWidth-1:0] hits;
    logic [1:0]                 unused_tag;
    logic [TagWidth-1:0]        tag;
    logic [7:0]                 block_type;
  } evb_end_payload_t;

  // Output queue entry; a marker closes a discard read and is never sent
  typedef struct packed {
    logic                marker;
    logic                event_end;
    logic                free_tag;
    logic [TagWidth-1:0] tag;
    block_t              block;
  } enc_out_entry_t;

endpackage
