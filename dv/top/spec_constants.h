// Interface constants and harness assumptions

#pragma once

#include <cstdint>

namespace harness {

// Clocks
constexpr int kEdgesPerBc = 12;
constexpr int kEdgesPerCmdBit = 3;
constexpr int kBitsPerFrame = 16;
constexpr int kEdgesPerFrame = kEdgesPerCmdBit * kBitsPerFrame;
constexpr int kBcsPerFrame = 4;

// Matrix geometry
constexpr int kPixelColsPerCoreCol = 8;
constexpr int kPixelRowsPerRegion = 4;
constexpr int kPixelColsPerRegion = 4;
constexpr int kPixelsPerRegion = 16;
constexpr int kRegionRowsPerSegment = 16;
constexpr int kTimestampBits = 11;
constexpr int kBcidModulo = 4096;

// Trigger timing, and the region's BC w + 3 in which it handles window w
constexpr int kTriggerDelayK = 14;
constexpr int kWindowLagBcs = 3;
constexpr int kReadHoldMargin = 2;
constexpr int kLatencyMin = 16;
constexpr int kLatencyMax = 1023;
constexpr int kNumTags = 64;
constexpr int kNonOwnerReadPlaces = 16;

// ToT modes of TOT_CTRL.mode
constexpr int kTotLinear = 0;
constexpr int kTotDualSlope = 1;
constexpr int kTotBinary = 2;

// Command symbols
constexpr uint8_t kSymbolNoop = 0xA9;
constexpr uint8_t kSymbolBcr = 0xAA;
constexpr uint8_t kSymbolReadLow = 0xAC;
constexpr uint8_t kSymbolReadHigh = 0xB1;
constexpr uint8_t kSymbolWriteRegister = 0xB2;
constexpr uint8_t kSymbolReadRegister = 0xB4;
constexpr uint8_t kSymbolCal = 0xB8;
constexpr uint8_t kSymbolSyncFirst = 0xF0;
constexpr uint8_t kSymbolSyncSecond = 0x0F;
constexpr uint8_t kSymbolInvalid = 0xC3;
constexpr uint16_t kFrameSync = 0xF00F;
constexpr uint16_t kFrameNoop = 0xA9A9;
constexpr uint16_t kFrameBcr = 0xAAAA;
constexpr int kInPhaseLatestEdge = 4;
constexpr int kCommandReleasePhase = 10;
constexpr int kSyncFramesToLock = 4;
constexpr int kSyncFramesAfterReset = 8;
constexpr int kBadFramesToLoseLock = 4;
constexpr int kSyncPeriodFramesMax = 64;

// Run records of clustered events
constexpr int kRunPixelsMax = 16;
constexpr int kRunPixelColBits = 3;
constexpr int kRunStepShortMax = 8;
constexpr int kRunStepShortBits = 3;
constexpr int kRunStepLongBits = 9;
constexpr int kRunLengthShortMax = 4;
constexpr int kRunLengthShortBits = 2;
constexpr int kRunLengthLongBits = 4;

// Output blocks
constexpr int kBlockBits = 66;
constexpr int kPayloadBits = 64;
constexpr int kLaneWidth = 8;
constexpr int kNumLanes = 4;
constexpr int kScramblerTapNear = 39;
constexpr int kScramblerTapFar = 58;
constexpr uint8_t kBlockIdle = 0x1E;
constexpr uint8_t kBlockAlignment = 0x4B;
constexpr uint8_t kBlockEventStart = 0x78;
constexpr uint8_t kBlockEventEnd = 0xB4;
constexpr uint8_t kBlockService = 0xD2;
constexpr int kServiceRegisterRead = 0x01;
constexpr int kServiceMonitorWord = 0x02;
constexpr int kMonitorHistogramBase = 0x8000;
constexpr int kHitCountMax = 65535;
constexpr int kBlockQueueDepth = 128;
constexpr int kAlignPeriodMin = 2;

// Monitoring
constexpr int kCountersPerColumn = 6;
constexpr int kCounterHits = 0;
constexpr int kCounterStagingFull = 1;
constexpr int kCounterBufferFull = 2;
constexpr int kCounterTagRefused = 3;
constexpr int kCounterTagTimeout = 4;
constexpr int kCounterTruncated = 5;
constexpr int kHitOrBcDelay = 6;

// Calibration
constexpr int kCalBcOffset = 12;

// Assumptions where the specification leaves a choice open. Each is used in
// one place only, so a change of the specification is a change of one line.

// Sync headers in a row before a lane receiver declares block lock
constexpr int kBlockLockHeaders = 32;

// PIXCFG_RDATA holds the bit that leaves the chain tail in each step
constexpr bool kConfigReadbackBitLeavingTail = true;

// Analog injection reaches the discriminator this many clk_480 cycles after
// cal_strobe_o rises (front-end model, not a chip property)
constexpr int kAnalogInjectionDelay = 36;

}  // namespace harness
