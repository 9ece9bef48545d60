// Model timing constants and open choices

#pragma once

#include <cstdint>

namespace jr {
namespace timing {

// Stated by the specification
constexpr int kEdgesPerBc = 12;
constexpr int kEdgesPerBit = 3;
constexpr int kBitsPerFrame = 16;
constexpr int kTriggerDelay = 14;
constexpr int kReadHoldMargin = 2;
constexpr int kWindowLag = 3;
constexpr int kStagingRows = 3;
constexpr int kSlotsPerSlotRow = 8;
constexpr int kFieldBits = 4;
constexpr int kToaEnableBit = 8;
constexpr int kSegmentRegionRows = 16;
constexpr int kSegmentTagQueue = 4;
constexpr int kColumnFifoDepth = 8;
constexpr int kBlockQueueDepth = 128;
constexpr int kNonOwnerReadPlaces = 16;
constexpr int kRegisterReadsWaiting = 4;
constexpr int kSyncFramesToLock = 4;
constexpr int kBadFramesToLoseLock = 4;
constexpr int kBcrToZeroBcs = 4;
constexpr int kCalDelayBase = 12;
constexpr int kHitOrDelayBcs = 6;
constexpr int kBlockBits = 66;
constexpr int kLaneBits = 8;
constexpr int kAlignPeriodMin = 2;
constexpr int kServiceRatioMin = 2;

// Command release: a frame whose first bit starts at phase 0 to 4 of BC f starts at command BC f,
// and its commands are released in phase 10 of BC f + 4
constexpr int kCmdInPhaseLast = 4;
constexpr int kCmdReleaseBcs = 4;
constexpr int kCmdReleasePhase = 10;

// Read dispatch: decided in phase 10 for the broadcast of the next BC, no earlier than BC d + 2 for a
// read released in BC d, and seen by every segment 8 BCs after it is put on the broadcast
constexpr int kReadDispatchPhase = 10;
constexpr int kReadReleaseToBroadcastBcs = 2;
constexpr int kBroadcastToRegionBcs = 8;

// A non-owner read released in cycle d leaves the read queue in cycle d + 3 or later, and no earlier
// than three cycles after the read before it left; an owner read leaves no earlier than five cycles
// after the read before it
constexpr int kNonOwnerLeaveEdges = 3;
constexpr int kReadLeaveGapEdges = 3;
constexpr int kOwnerLeaveGapEdges = 5;

// Column flow control: a segment takes a read tag as its head tag from the BC after the tag reached it,
// and every segment has a hold stage of one beat and a repeater of two
constexpr int kReadTagToGrantBcs = 1;
constexpr int kRepeaterBeats = 2;

// Column FIFO: a beat sent in BC t is written in phase 1 of BC t + 1, at the edge that ends it, and can
// be taken by the event builder from phase 2, unless a matrix reset is first sampled at that edge or
// earlier; pops of BC t are spent from BC t + 2
constexpr int kFifoWritePhase = 1;
constexpr int kFifoReadAfterWriteEdges = 1;
constexpr int kCreditReturnBcs = 2;

// Event builder, in clk_480 cycles from the cycle p in which a read is taken
constexpr int kEvbFirstBeatEdges = 2;
constexpr int kEvbEndAfterLastBeatEdges = 1;
constexpr int kEvbNextEventEdges = 1;

// The packer takes a region record of up to this many coded bits in one step, and a longer one in two
constexpr int kPackPartBits = 118;

// Cluster compression: runs of up to 16 pixels along the 8 pixel columns of a core column, and the
// codes of the run record fields
constexpr int kRunPixelsMax = 16;
constexpr int kPixelColsPerCoreCol = 8;
constexpr int kRunPixelColBits = 3;
constexpr int kRunStepShortMax = 8;
constexpr int kRunStepShortBits = 3;
constexpr int kRunStepLongBits = 9;
constexpr int kRunLengthShortMax = 4;
constexpr int kRunLengthShortBits = 2;
constexpr int kRunLengthLongBits = 4;
constexpr int kEncCtrlClusterBit = 1;

// Encoder: the builder's output register, a two-item input buffer, four code stages and the packer's
// input register, then an output buffer of four blocks in front of the block queue
constexpr int kEncoderInputItems = 2;
constexpr int kEncoderStages = 5;
constexpr int kPackerOutputPlaces = 4;

// Output: a block reaches its lane four cycles after its slot is decided, and at most two stripes
// are decided ahead of the gearboxes
constexpr int kSlotToLaneEdges = 4;
constexpr int kStripesAhead = 2;

// Output stripe decisions (Cycle timing of the periphery, slots): the first stripe after a periphery
// reset is decided in the cycle in which the periphery leaves reset, and stripe s from the cycle after
// the gearboxes start stripe s - 2, which is cycle G + floor(66 (s - 2) / 8) for the first gearbox cycle G
constexpr int kFirstStripeEdges = 0;
constexpr int kStripeDecideAfterStartEdges = 1;

// Monitoring: column reports are captured in phase 0, and column j takes its periphery reports in
// phase 1 + (j mod 8), at least two cycles after they were made; MON_DATA is sampled in phase 11
constexpr int kReportCapturePhase = 0;
constexpr int kPeripheryReportFirstPhase = 1;
constexpr int kPeripheryReportPhases = 8;
constexpr int kPeripheryReportMinEdges = 2;
constexpr int kMonDataSamplePhase = 11;

// Monitoring: a column report of the region's BC t is captured at the end of phase 0 of BC t + 8
constexpr int kReportCaptureBcs = 8;

// A monitor word is offered in phase 1, at most one per BC, and takes its value in the cycle its slot
// is decided
constexpr int kMonitorOfferPhase = 1;

// The two pixel configuration steps of a PIXCFG_DATA write released in BC b run in BCs b + 1 and b + 2
constexpr int kPixcfgFirstStepBcs = 1;

// A reset input that changes between clk_480 edges x - 1 and x is first sampled by clk_480 at edge x
// and by clk_bx at edge 12 ceil(x / 12). When BC m starts at the clk_bx edge that first samples the
// rise of rst_bx_ni, the matrix runs again, and records hits, from BC and window m + 1, and the windows
// before m + 2 are flagged.
constexpr int kMatrixResetRunBcs = 1;
constexpr int kMatrixResetFlagWindow = 2;

// The discriminators are sampled again from edge 12 (m + 1) + this, so a pulse high only in the first
// sample of window m + 1 at WINDOW_PHASE 0 makes no hit
constexpr int kMatrixResetFirstSample = 1;

// The periphery sees the matrix in reset from the cycle after edge a, the clk_480 edge that first
// samples the fall of rst_bx_ni, up to and including phase 1 of BC m + 1
constexpr int kMatrixResetSeenEdges = 1;
constexpr int kMatrixStateSyncEdges = 2;

// The matrix sees the periphery in reset from BC f + 1, clk_bx edge f being the first to sample the fall of
// rst_480_ni, so it runs BC f as usual
constexpr int kPeriphResetSeenBcs = 1;

// When clk_480 edge 12 e + j first samples the rise of rst_480_ni, the matrix records hits from window
// e + 10 and runs again from BC e + 13, and the windows before e + 11 are flagged, for every j
constexpr int kPeriphResetRecordWindow = 10;
constexpr int kPeriphResetFlagWindow = 11;
constexpr int kPeriphResetMatrixRunBcs = 13;

// The periphery leaves reset at the edge after the one that first samples the rise of rst_480_ni, so
// its first update is at the edge after that
constexpr int kPeriphResetSyncEdges = 2;

// A LATENCY, TOT_CTRL or WINDOW_PHASE write released in BC b is in force in the matrix from BC b + 1,
// and windows b - 1 and later are sampled with the new phase
constexpr int kRegisterToMatrixBcs = 1;
constexpr int kWindowPhaseFirstWindow = -1;

// Streaming mode: the mode decision, the frame tag, the frame read and the internal trigger of a BC
// are made in phase 11, and frames are 8 x 2^code BCs long
constexpr int kStreamPhase = 11;
constexpr int kFrameLengthBase = 8;
constexpr int kFrameOffsetBaseBits = 3;

// An entry write released in BC b latches LATENCY and FRAME_LENGTH in the next cycle, so the entry
// BC is b + 1 or later
constexpr int kStreamEntryAfterLatchBcs = 1;

// Every beat carries the low six bits of its entry's timestamp
constexpr int kBeatTimestampBits = 6;

// Not stated by the specification. Each value below is the model's choice.

// An owner read dispatched in cycle x can be taken by the event builder from cycle x + this;
// a non-owner read leaving the read queue likewise
constexpr int kEvbReadEdges = 2;

// Reads, owner or not, that the event builder holds before it starts them
constexpr int kEvbWaitingReads = 8;

// A non-owner read, and an owner read closed by a matrix reset before it started, ends this many
// cycles after it is taken
constexpr int kEvbEmptyEventEndEdges = 3;

// A block offered to the queue in cycle e can fill a slot decided in cycle e + this
constexpr int kQueueToSlotEdges = 1;

// The lanes show the byte of gearbox cycle x in cycle x + this, so a periphery reset first sampled at
// that edge cuts the byte
constexpr int kGearboxToLaneEdges = 1;

// A register read service word is pending this many cycles after the RDREG takes effect
constexpr int kServiceWordEdges = 3;

// A slot decided in the cycle of the monitor offer can take the word, and the next word is offered no
// earlier than the cycle after the last one was taken
constexpr int kMonitorOfferEdges = 0;
constexpr int kMonitorTakenEdges = 1;

// The occupancy sample of the region's BC t is counted in BC t + this
constexpr int kOccupancyCaptureBcs = 2;

// The tag timeout is checked in this phase of every BC (any phase before command release fits)
constexpr int kTimeoutPhase = 0;

// After rst_480_ni rises in BC e the columns sample the occupancy (of their cleared regions) from BC
// e + this, while the matrix still sees the periphery in reset
constexpr int kPeriphResetSamplerRunBcs = 2;

// The occupancy pointer of each column is at region 1 in the first BC the matrix runs after a matrix
// reset, and a periphery reset leaves it stepping
constexpr int kOccupancyPointerLead = 1;

// The periphery captures the occupancy sample of BC c at edge 12 c + this, and a matrix reset that
// falls at or before that edge clears it
constexpr int kOccupancyCaptureEdge = 1;

// Open choices of behaviour

// A non-owner read gives back its place in the read queue when it moves to the event builder, which
// holds it among its eight waiting reads (true keeps the place until its event end)
constexpr bool kNonOwnerPlaceUntilEventEnd = false;

// An owner read still in the read queue at a matrix reset gets MATRIX_RESET in its event start and end
constexpr bool kFlagQueuedReadsAtMatrixReset = true;

}  // namespace timing
}  // namespace jr
