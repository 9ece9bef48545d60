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
constexpr int kCreditReturnBcs = 2;
constexpr int kBlockQueueDepth = 128;
constexpr int kNonOwnerReadPlaces = 16;
constexpr int kSyncFramesToLock = 4;
constexpr int kBadFramesToLoseLock = 4;
constexpr int kBcrToZeroBcs = 4;
constexpr int kCalDelayBase = 12;
constexpr int kHitOrDelayBcs = 6;
constexpr int kEdgesPerFourBlocks = 33;

// Not stated by the specification. Each value below is the model's choice.

// Edges from the end of a frame's last bit to the cycle in which its command takes effect
constexpr int kCmdDecodeEdges = 2;

// A frame whose first bit starts at phase 0 to 3 of BC f starts at command BC f, a later phase at f + 1
constexpr int kCmdInPhaseLast = 3;

// A matrix-side register (LATENCY for expiry, TOT_CTRL, WINDOW_PHASE) written in BC b applies from BC b + 1
constexpr int kRegisterToMatrixBcs = 1;

// An owner read decoded at edge d can be sent to the columns in BC n only when 12 n >= d + this
constexpr int kReadDispatchEdges = 12;

// A read tag sent to the columns in BC n can be granted in every segment from BC n + this
constexpr int kReadTagSegmentBcs = 0;

// A column whose last beat of a tag enters the FIFO in BC t no longer has it outstanding from BC t + this
constexpr int kOutstandingReleaseBcs = 1;

// A beat that enters the column FIFO in BC t can be taken by the event builder from edge 12 (t + 1) + this
constexpr int kFifoReadEdges = 0;

// A read that leaves the read queue at edge x reaches the event builder at x + this
constexpr int kEvbReadEdges = 1;

// The event builder looks at the first column this many cycles after the event start
constexpr int kEvbHeaderToSelectEdges = 1;

// Cycles lost when the event builder moves to a column with hits
constexpr int kEvbSwitchEdges = 1;

// The next event can start this many cycles after the event end
constexpr int kEvbNextEventEdges = 1;

// Blocks of an event builder cycle enter the block queue this many cycles later
constexpr int kEncoderEdges = 4;

// The event builder stalls while the block queue plus the blocks still in the encoder reach this level
constexpr int kQueueStallLevel = kBlockQueueDepth - 4;

// A block that enters the queue at edge e can fill a slot decided at e + this
constexpr int kQueueToSlotEdges = 1;

// The first stripe after a periphery reset is decided this many cycles after the reset has ended
constexpr int kFirstStripeEdges = 16;

// A slot decided at edge e has left the lane completely at e + this
constexpr int kSlotToLaneEdges = 24;

// A register read service word is pending this many cycles after the RDREG takes effect
constexpr int kServiceWordEdges = 2;

// The tag timeout is checked at this phase of every BC
constexpr int kTimeoutPhase = 0;

// Reset synchronizers: the matrix leaves reset at BC ceil(release / 12) + this
constexpr int kMatrixResetSyncBcs = 1;

// The periphery leaves reset this many cycles after rst_480_ni rises
constexpr int kPeriphResetSyncEdges = 2;

// The matrix sees the periphery in reset until this many BCs after the BC in which the periphery leaves reset
constexpr int kMatrixSeesPeriphResetBcs = 1;

// The first pixel configuration step of a PIXCFG_DATA write decoded in BC b runs in BC b + this
constexpr int kPixcfgFirstStepBcs = 1;

// The occupancy pointer of each column starts at region 0 in the first BC after a matrix reset
constexpr bool kOccupancyPointerFromReset = true;

// Open choices of behaviour

// A masked pixel stays low during a digital injection
constexpr bool kMaskOverridesInjection = true;

// A non-owner read holds its place until its event end leaves the event builder
constexpr bool kNonOwnerPlaceUntilEventEnd = true;

// A non-owner read dropped for lack of places is also counted in READ_UNKNOWN
constexpr bool kDroppedReadCountsUnknown = true;

// An owner read still in the read queue at a matrix reset gets MATRIX_RESET in its event start and end
constexpr bool kFlagQueuedReadsAtMatrixReset = true;

// A matrix reset also clears the pixel configuration
constexpr bool kMatrixResetClearsPixelConfig = true;

// The monitor starts its cycle at column 0, counter 0 whenever MON_CTRL.enable is set
constexpr bool kMonitorRestartsOnEnable = true;

}  // namespace timing
}  // namespace jr
