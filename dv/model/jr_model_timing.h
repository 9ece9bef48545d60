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
constexpr int kSegmentRegionRows = 16;
constexpr int kSegmentTagQueue = 4;
constexpr int kRepeaterDepth = 2;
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

// Column FIFO: a beat sent in BC t is written in phase 1 of BC t + 1; pops of BC t are spent from BC t + 2
constexpr int kFifoWritePhase = 1;
constexpr int kCreditReturnBcs = 2;

// Event builder and encoder, in clk_480 cycles from the cycle p in which a read is taken
constexpr int kEvbFirstBeatEdges = 2;
constexpr int kEvbStartBlockEdges = 8;
constexpr int kEncoderEdges = 6;
constexpr int kEvbEndAfterLastBeatEdges = 1;
constexpr int kEvbNextEventEdges = 1;

// Output: a block reaches its lane four cycles after its slot is decided, and at most two stripes
// are decided ahead of the gearboxes
constexpr int kSlotToLaneEdges = 4;
constexpr int kStripesAhead = 2;

// Monitoring: column reports are captured in phase 0, and column j takes its periphery reports in
// phase 1 + (j mod 8), at least two cycles after they were made; MON_DATA is sampled in phase 11
constexpr int kReportCapturePhase = 0;
constexpr int kPeripheryReportFirstPhase = 1;
constexpr int kPeripheryReportPhases = 8;
constexpr int kPeripheryReportMinEdges = 2;
constexpr int kMonDataSamplePhase = 11;

// The two pixel configuration steps of a PIXCFG_DATA write released in BC b run in BCs b + 1 and b + 2
constexpr int kPixcfgFirstStepBcs = 1;

// Not stated by the specification. Each value below is the model's choice.

// A matrix-side register (LATENCY for expiry, TOT_CTRL, WINDOW_PHASE) written in BC b applies from BC b + 1
constexpr int kRegisterToMatrixBcs = 1;

// A segment grants from the BC after a read tag reaches it; a beat granted in BC g leaves the column
// for its FIFO in BC g + 3, and an empty marker made in BC g in BC g + 2
constexpr int kReadTagToGrantBcs = 1;
constexpr int kGrantToOutputBcs = 3;
constexpr int kMarkerToOutputBcs = 2;

// A column spends its credit when it grants a beat or makes an empty marker, not when the beat leaves it
constexpr bool kCreditAtGrant = false;

// A FIFO entry written in cycle e can be taken by the event builder from cycle e + this
constexpr int kFifoReadAfterWriteEdges = 3;

// An owner read dispatched in cycle x can be taken by the event builder from cycle x + this;
// a non-owner read leaving the read queue likewise
constexpr int kEvbReadEdges = 2;

// A non-owner read, and an owner read closed by a matrix reset before it started, ends this many
// cycles after it is taken
constexpr int kEvbEmptyEventEndEdges = 3;

// The encoder pipeline stalls as a whole while the block queue holds this many blocks
constexpr int kQueueStallLevel = kBlockQueueDepth;

// A block offered to the queue in cycle e can fill a slot decided in cycle e + this
constexpr int kQueueToSlotEdges = 1;

// Stripe s is decided this many cycles after the gearboxes start stripe s - 2, in cycle
// G + floor(66 (s - 2) / 8), G being the first gearbox cycle
constexpr int kStripeDecideAfterStartEdges = 1;

// The first stripe after a periphery reset is decided this many cycles after the periphery leaves reset
constexpr int kFirstStripeEdges = 0;

// A register read service word is pending this many cycles after the RDREG takes effect
constexpr int kServiceWordEdges = 2;

// The monitor offers at most one word per BC, in this phase, once the last word was taken, and a
// slot can take the word from the cycle after the offer
constexpr int kMonitorOfferPhase = 0;
constexpr int kMonitorTakenEdges = 1;
constexpr int kMonitorOfferEdges = 1;

// Slots of alignment stripes count in the slot number k of the service reservation
constexpr bool kAlignmentSlotsCounted = true;

// The column reports of the region's BC t are captured in BC t + this
constexpr int kReportCaptureBcs = 8;

// The occupancy sample of the region's BC t is counted in BC t + this
constexpr int kOccupancyCaptureBcs = 2;

// A TAG_TIMEOUT or TRUNCATED report is made this many cycles after the event builder takes the beat
constexpr int kLossReportEdges = 0;

// The tag timeout is checked in this phase of every BC (any phase before command release fits)
constexpr int kTimeoutPhase = 0;

// Reset synchronizers: the matrix leaves reset at BC ceil(release / 12) + this
constexpr int kMatrixResetSyncBcs = 1;

// The periphery sees the matrix leave reset this many cycles after the BC from which the matrix runs
constexpr int kMatrixStateSyncEdges = 2;

// The periphery leaves reset this many cycles after rst_480_ni rises
constexpr int kPeriphResetSyncEdges = 2;

// The matrix sees the periphery in reset until this many BCs after the BC in which the periphery leaves reset
constexpr int kMatrixSeesPeriphResetBcs = 1;

// The occupancy pointer of each column is at region 1 in the first BC the matrix runs after a reset
constexpr int kOccupancyPointerLead = 1;

// Open choices of behaviour

// A non-owner read holds its place until its event end leaves the event builder
constexpr bool kNonOwnerPlaceUntilEventEnd = true;

// An owner read still in the read queue at a matrix reset gets MATRIX_RESET in its event start and end
constexpr bool kFlagQueuedReadsAtMatrixReset = true;

// A matrix reset that cuts a two-beat region record after its first beat still
// sends the ToT values of its second slot row
constexpr bool kCompleteRecordAtMatrixReset = true;

// A matrix reset also clears the pixel configuration
constexpr bool kMatrixResetClearsPixelConfig = true;

// A write that changes the LANES value restarts the stripes, even from one four-lane code to the other
constexpr bool kLanesRestartOnAnyChange = true;

}  // namespace timing
}  // namespace jr
