// Jigsaw-ROC shared definitions

package jr_pkg;

  // Matrix geometry
  localparam int unsigned RegionPixelRows = 4;
  localparam int unsigned RegionPixelCols = 4;
  localparam int unsigned RegionPixels = RegionPixelRows * RegionPixelCols;
  localparam int unsigned CoreRegionCols = 2;
  localparam int unsigned CorePixelCols = CoreRegionCols * RegionPixelCols;
  localparam int unsigned SegmentRegionRows = 16;
  localparam int unsigned FullCoreCols = 50;
  localparam int unsigned FullRegionRows = 96;
  localparam int unsigned MaxRegionsPerCol = CoreRegionCols * FullRegionRows;
  localparam int unsigned RegionIndexWidth = $clog2(MaxRegionsPerCol);
  localparam int unsigned CoreColWidth = $clog2(FullCoreCols);
  localparam int unsigned NumHitOrLines = 4;

  // Time and tags
  localparam int unsigned PhasesPerBc = 12;
  localparam int unsigned PhaseWidth = 4;
  localparam int unsigned TsWidth = 11;
  localparam int unsigned BcidWidth = 12;
  localparam int unsigned TagWidth = 6;
  localparam int unsigned NumTags = 1 << TagWidth;
  localparam int unsigned LatencyWidth = 10;
  localparam int unsigned LatencyMin = 16;

  // Streaming frames of 8 x 2^code BCs; a beat carries the low timestamp bits of its window
  localparam int unsigned FrameCodeWidth = 2;
  localparam int unsigned FrameLengthMin = 8;
  localparam int unsigned FrameLengthMax = 64;
  localparam int unsigned BeatTsWidth = $clog2(FrameLengthMax);

  // Trigger distribution delay K and read hold margin, in BCs
  localparam int unsigned TrigDelayK = 14;
  localparam int unsigned ReadHoldMargin = 2;

  // Region handles window w in its BC w + RegionWindowDelay
  localparam int unsigned RegionWindowDelay = 3;

  // BCs from a column's broadcast input to the regions acting on it
  localparam int unsigned ColBcastStages = 8;

  // Injected samples in a broadcast seen in region BC t belong to BC t - InjectSampleLag
  localparam int unsigned InjectSampleLag = 2;

  // Command BCs from a CAL frame start to the earliest injection
  localparam int unsigned CalBaseDelay = 12;

  // ToT and region buffering
  localparam int unsigned TotWidth = 4;
  localparam int unsigned TotMax = (1 << TotWidth) - 1;
  localparam int unsigned SlotsPerRow = 8;
  localparam int unsigned NumStagingRows = 3;
  localparam int unsigned DefaultNumEntries = 24;
  localparam int unsigned DefaultNumSlotRows = 24;
  localparam int unsigned HitCountWidth = $clog2(RegionPixels + 1);

  // Time of arrival: fine phase of a leading edge, and the code of a hit stored without it
  localparam int unsigned ToaWidth = 4;
  localparam logic [ToaWidth-1:0] ToaAbsent = '1;

  // An entry keeps its ToT fields, then its ToA fields, in up to four slot rows
  localparam int unsigned EntrySlotRowsMax = 4;
  localparam int unsigned EntrySlotsMax = EntrySlotRowsMax * SlotsPerRow;
  localparam int unsigned SlotRowCountWidth = $clog2(EntrySlotRowsMax + 1);
  localparam int unsigned BeatIndexWidth = $clog2(EntrySlotRowsMax);

  // Column read flow
  localparam int unsigned SegTagQueueDepth = 4;
  localparam int unsigned ColFifoDepth = 8;
  localparam int unsigned ColCreditWidth = $clog2(ColFifoDepth + 1);
  localparam int unsigned ColSumWidth = $clog2(MaxRegionsPerCol * RegionPixels + 1);

  // Pixel configuration
  localparam int unsigned PixCfgBits = 8;
  localparam int unsigned TrimWidth = 5;

  // Registers
  localparam int unsigned RegAddrWidth = 8;
  localparam int unsigned RegDataWidth = 16;

  // Event and output path
  localparam int unsigned ReadQueueOwnerPlaces = NumTags;
  localparam int unsigned ReadQueueOtherPlaces = 16;
  localparam int unsigned NumLanes = 4;
  localparam int unsigned LaneWidth = 8;
  localparam int unsigned BlockBits = 66;
  localparam int unsigned PayloadBits = 64;
  localparam int unsigned MonIndexWidth = 16;

  typedef enum logic [1:0] {
    TOT_LINEAR = 2'd0,
    TOT_DUAL   = 2'd1,
    TOT_BINARY = 2'd2
  } tot_mode_e;

  typedef enum logic [2:0] {
    LOSS_STAGING_FULL = 3'd1,
    LOSS_BUFFER_FULL  = 3'd2,
    LOSS_TAG_REFUSED  = 3'd3,
    LOSS_TAG_TIMEOUT  = 3'd4,
    LOSS_TRUNCATED    = 3'd5
  } loss_cause_e;

  // Static configuration seen by every region
  typedef struct packed {
    logic [LatencyWidth-1:0] latency;
    tot_mode_e               tot_mode;
    logic [3:0]              tot_knee;
    logic                    toa_enable;
    logic [PhaseWidth-1:0]   window_phase;
  } matrix_cfg_t;

  // Global register values, as voted, seen by the periphery units
  typedef struct packed {
    logic [LatencyWidth-1:0]   latency;
    tot_mode_e                 tot_mode;
    logic [3:0]                tot_knee;
    logic                      toa_enable;
    logic [PhaseWidth-1:0]     window_phase;
    logic [1:0]                lanes;
    logic [11:0]               size_cap;
    logic [7:0]                busy_high;
    logic [7:0]                busy_low;
    logic [7:0]                service_ratio;
    logic [15:0]               tag_timeout;
    logic                      tot_suppress;
    logic                      cluster;
    logic                      mon_enable;
    logic [7:0]                align_period;
    logic [NumHitOrLines-1:0]  hitor_mask;
    logic [9:0]                cal_delay;
    logic [PhaseWidth-1:0]     cal_phase;
    logic [7:0]                cal_width;
    logic [9:0]                cal_amp;
    logic                      stream_enable;
    logic [FrameCodeWidth-1:0] frame_code;
  } periph_cfg_t;

  // Per-BC broadcast from the periphery to every region, delay-matched
  typedef struct packed {
    logic [TsWidth-1:0]     ts;
    logic                   trig_valid;
    logic [TsWidth-1:0]     trig_ts;
    logic [TagWidth-1:0]    trig_tag;
    logic                   trig_discard;
    logic                   read_valid;
    logic [TagWidth-1:0]    read_tag;
    logic [PhasesPerBc-1:0] inject_samples;
  } bcast_t;

  // Fields an entry stored for its hits, fixed when its staging row was allocated
  typedef struct packed {
    logic tot;
    logic toa;
  } slot_layout_t;

  // One column beat: slot row `index` of a region's entry, or the column's empty marker.
  // An entry of r slot rows sends max(r, 1) beats, all with its hitmap and layout.
  typedef struct packed {
    logic                                 last;
    logic                                 empty;
    logic [BeatIndexWidth-1:0]            index;
    slot_layout_t                         layout;
    logic [TagWidth-1:0]                  tag;
    logic [BeatTsWidth-1:0]               ts;
    logic [RegionIndexWidth-1:0]          region;
    logic [RegionPixels-1:0]              hitmap;
    logic [SlotsPerRow-1:0][TotWidth-1:0] slots;
  } col_beat_t;

  // Per-BC hit and loss counts of one region
  typedef struct packed {
    logic [HitCountWidth-1:0] hits_written;
    logic [HitCountWidth-1:0] lost_staging;
    logic [HitCountWidth-1:0] lost_buffer;
    logic [HitCountWidth-1:0] lost_refused;
  } region_report_t;

  // Per-BC hit and loss sums of one core column
  typedef struct packed {
    logic [ColSumWidth-1:0] hits_written;
    logic [ColSumWidth-1:0] lost_staging;
    logic [ColSumWidth-1:0] lost_buffer;
    logic [ColSumWidth-1:0] lost_refused;
  } col_report_t;

  // Pixel configuration shift control for one core column
  typedef struct packed {
    logic                     shift;
    logic                     recirculate;
    logic [CorePixelCols-1:0] data;
  } pixcfg_ctrl_t;

  // Command decoder outputs
  typedef struct packed {
    logic       valid;
    logic [3:0] pattern;
    logic [3:0] tag_base;
  } cmd_trig_t;

  typedef struct packed {
    logic                    write;
    logic                    read;
    logic [RegAddrWidth-1:0] addr;
    logic [RegDataWidth-1:0] data;
  } reg_req_t;

  // One read taken from the read queue, in request order; a frame read
  // carries its frame's first BCID, first timestamp bits and length code
  typedef struct packed {
    logic                      owner;
    logic                      discard;
    logic                      matrix_reset;
    logic [TagWidth-1:0]       tag;
    logic [BcidWidth-1:0]      bcid;
    logic                      stream;
    logic [FrameCodeWidth-1:0] frame_code;
    logic [BeatTsWidth-1:0]    first_ts;
  } read_desc_t;

  // Block handed to the output unit: sync header 10 when ctrl, else 01
  typedef struct packed {
    logic                   ctrl;
    logic [PayloadBits-1:0] payload;
  } block_t;

  // Service word for the output unit
  typedef enum logic [7:0] {
    SVC_REG_READ = 8'h01,
    SVC_MONITOR  = 8'h02
  } svc_kind_e;

  typedef struct packed {
    svc_kind_e                kind;
    logic [MonIndexWidth-1:0] index;
    logic [31:0]              value;
  } svc_word_t;

  // Control block type bytes
  localparam logic [7:0] BlkTypeIdle = 8'h1E;
  localparam logic [7:0] BlkTypeAlign = 8'h4B;
  localparam logic [7:0] BlkTypeEventStart = 8'h78;
  localparam logic [7:0] BlkTypeEventEnd = 8'hB4;
  localparam logic [7:0] BlkTypeService = 8'hD2;

  // Event header and trailer flags
  localparam int unsigned HdrFlagBusy = 0;
  localparam int unsigned HdrFlagTagUnknown = 1;
  localparam int unsigned HdrFlagMatrixReset = 2;
  localparam int unsigned HdrFlagTotPresent = 3;
  localparam int unsigned HdrFlagToaPresent = 4;
  localparam int unsigned TrlFlagTruncated = 0;
  localparam int unsigned TrlFlagMatrixReset = 1;
  localparam int unsigned TrlFlagTagUnknown = 2;

endpackage
