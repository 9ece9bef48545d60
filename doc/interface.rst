Jigsaw-ROC interface specification
==================================

Jigsaw-ROC is the digital readout of a 384 x 400 hybrid pixel matrix of 50 x 50 um pixels.
The matrix is divided into regions of 4 x 4 pixels, 96 region rows by 100 region columns.
Two region columns form a core column, so the chip has 50 core columns, each 8 pixels wide and 384 pixels tall.
The matrix runs on the 40 MHz bunch-crossing clock, and the periphery runs on a 480 MHz clock that is twelve times faster and phase-aligned with it.

A hit is a rising edge of one pixel discriminator.
The region that owns the pixel assigns the edge to a bunch crossing (BC), measures its time over threshold (ToT) and, when enabled, its time of arrival (ToA) inside the BC, and stores it in its latency buffer.
A trigger on the command input names a BC and gives it a 6-bit tag.
Every region marks the hits of that BC with the tag, and frees unmarked hits once no trigger can name them any more.
A read request on the command input names a tag.
The core columns drain the hits of that tag, the event builder merges the columns into one event, the encoder codes the hits, and the output unit sends the event in 64b/66b blocks on one, two or four lanes of 3.84 Gb/s.
In streaming mode the chip triggers every BC itself and reads out every hit, one event per frame of 8 to 64 BCs (`Streaming mode`_).

This document is the contract for the ports, the command stream, the registers and the output data.
Where it gives a rule in cycles, the rule is exact, and the reference model follows it.

.. contents::
   :local:
   :depth: 1

Clocks and resets
-----------------

``clk_bx_i`` runs at 40 MHz and ``clk_480_i`` at 480 MHz.
Every twelfth rising edge of ``clk_480_i`` coincides with a rising edge of ``clk_bx_i``.
In this document, BC *n* is the clk_bx cycle that starts at clk_bx rising edge *n*, and phase *j* of BC *n* (0 to 11) is the clk_480 cycle that starts at clk_480 edge 12 *n* + *j*.
Cycle *x* is the clk_480 cycle that starts at clk_480 edge *x*.

Each clock domain has its own asynchronous active-low reset.
``rst_bx_ni`` resets the matrix (regions and core columns).
``rst_480_ni`` resets the periphery (command decoder, trigger and tag logic, registers, event builder, encoder, output, calibration and monitoring).
Both are asserted at once and released through synchronizers inside the block, and each domain sees the reset of the other through a synchronizer of its own.
A reset input must change between rising edges of ``clk_480_i``, because a change at a clock edge has no defined outcome in silicon, and every rule of this document is stated for such changes.
A reset input that changes in phase *j* of BC *n* is first sampled by clk_480 at edge 12 *n* + *j* + 1 and by clk_bx at edge *n* + 1, which are the same edge when *j* = 11.
`Resets`_ states every reset rule from these sample edges, so each rule holds for a change in any phase.

The periphery finds phase 0 by itself after each periphery reset, and then keeps counting the phase, because the two clocks stay aligned.
When clk_480 edge 12 *e* + *j* first samples the release of ``rst_480_ni``, the periphery knows the phase from phase 2 of BC *e* + 3, for every *j*, and BC *e* + 3 is the first BC that it counts.
A matrix reset does not touch the phase.

Ports
-----

The matrix-size parameters of ``jr_top`` set the number of core columns and region rows.

.. list-table::
   :header-rows: 1
   :widths: 22 10 10 58

   * - parameter
     - full chip
     - default
     - meaning
   * - ``NUM_CORE_COLS``
     - 50
     - 2
     - Core columns (8 pixel columns each).
   * - ``NUM_REGION_ROWS``
     - 96
     - 8
     - Region rows (4 pixel rows each). A multiple of 16 uses whole column segments; 8 uses one half segment.

The statistical slice is 2 x 96 (16 pixel columns, full height) and the layout slice is 2 x 8 (16 pixel columns, 32 pixel rows).
Below, *C* = 8 x ``NUM_CORE_COLS`` pixel columns and *R* = 4 x ``NUM_REGION_ROWS`` pixel rows.
Pixel (*c*, *r*) is pixel column *c* counted from the left and pixel row *r* counted from the periphery.

.. list-table::
   :header-rows: 1
   :widths: 24 6 14 10 46

   * - port
     - dir
     - width
     - clock
     - meaning
   * - ``clk_bx_i``
     - in
     - 1
     - \-
     - 40 MHz bunch-crossing clock.
   * - ``clk_480_i``
     - in
     - 1
     - \-
     - 480 MHz periphery clock, phase-aligned with ``clk_bx_i``.
   * - ``rst_bx_ni``
     - in
     - 1
     - async
     - Matrix reset, active low.
   * - ``rst_480_ni``
     - in
     - 1
     - async
     - Periphery reset, active low.
   * - ``pix_disc_i``
     - in
     - [C-1:0][R-1:0]
     - clk_480
     - Discriminator outputs, ``pix_disc_i[c][r]``. Sampled at every clk_480 rising edge. A pulse must be at least one clk_480 period long.
   * - ``pix_trim_o``
     - out
     - [C-1:0][R-1:0][4:0]
     - static
     - 5-bit threshold trim of each pixel, from the pixel configuration.
   * - ``pix_inj_en_o``
     - out
     - [C-1:0][R-1:0]
     - static
     - Injection enable of each pixel, from the pixel configuration.
   * - ``cal_strobe_o``
     - out
     - 1
     - clk_480
     - Analog injection strobe to the front ends (`Calibration`_).
   * - ``cal_amp_o``
     - out
     - 10
     - clk_480
     - Analog injection amplitude code, the value of register CAL_AMP.
   * - ``cmd_i``
     - in
     - 1
     - async
     - 160 Mb/s command stream (`Command stream`_). Sampled three times per bit by clk_480.
   * - ``lane_data_o``
     - out
     - [3:0][7:0]
     - clk_480
     - Eight bits per clk_480 cycle to the serializer of each lane; bit 0 is sent first (`Output lanes`_).
   * - ``hit_or_o``
     - out
     - 4
     - clk_480
     - Hit-OR lines (`Monitoring`_).
   * - ``busy_o``
     - out
     - 1
     - clk_480
     - Busy state of the output path (`Busy and truncation`_).

Hit detection
-------------

Sampling window
~~~~~~~~~~~~~~~

Sample *k* of a pixel is the value of ``pix_disc_i`` at clk_480 edge *k*.
With the window phase *p* (register WINDOW_PHASE, 0 to 11), the window of BC *w* holds the twelve samples 12 *w* + *p* to 12 *w* + *p* + 11.
A pixel has a rising step in window *w* when one of these samples is 1 and the sample before it is 0.
Digital injection acts as if the pixel's discriminator were high during the injected samples (`Calibration`_).
A masked pixel is seen as low, also against digital injection, and so is every pixel of a core column in a window that its region handles in a BC in which the column's configuration chains shift.
A window seen low counts as low also as the sample before the next window, so a pulse still high when the mask ends makes a leading edge in the first unmasked window.
A window uses the pixel configuration in force in the BC in which the region handles it, and a shift step that runs in BC *t* is in force from BC *t* + 1.
So the two steps of a PIXCFG_DATA write released in BC *b* mask windows *b* - 2 and *b* - 1, and the bits they shift in act from window *b*.

Leading edge and ToT
~~~~~~~~~~~~~~~~~~~~

A pixel is *measuring* from the window of its leading edge up to and including the first window, from the one of its leading edge on, that ends with a low sample.
A rising step in window *w* is a leading edge, and so a hit of BC *w*, only when the pixel is not measuring at the end of window *w* - 1.
A rising step that falls inside a pulse that is still being measured is ignored, and it is not a loss.

Let *n* be the number of consecutive windows, starting with the window of the leading edge, whose last sample is high.
The ToT is computed from *n* in the mode that was selected when the hit's staging row was allocated (register TOT_CTRL).

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - mode
     - ToT
     - saturation window count *S*
   * - linear (0)
     - min(*n*, 15)
     - 15
   * - dual-slope (1)
     - *n* if *n* <= *k*, else min(*k* + floor((*n* - *k*) / 4), 15), with knee *k* = max(TOT_CTRL.knee, 1)
     - *k* + 4 (15 - *k*)
   * - binary (2, 3)
     - none (sent as 0 when ToT is present in the data)
     - 1

A pixel's measurement ends in the first window whose last sample is low, or in the window in which *n* reaches *S*.
A pixel whose measurement ended by saturation stays *busy* until a window ends low, and it cannot make a leading edge before the window after that one.
A pulse that rises and falls inside its own window has *n* = 0 and ToT 0.
A pixel whose leading edge was lost to STAGING_FULL is measured all the same, so it makes no new edge before its pulse has ended.

Time of arrival
~~~~~~~~~~~~~~~

The *fine phase* of a leading edge in window *w* is the position (0 to 11) in its window of the first sample that is 1 while the sample before it is 0, counted from the window's first sample 12 *w* + *p*.
The sample before the window's first sample is the last sample of window *w* - 1, read low when that window was seen low.
It is the first rising step of the window, because a pixel that makes a leading edge in window *w* was not measuring at the end of window *w* - 1.
A fine phase is 1/12 BC (2.08 ns) wide.
Digital injection at CAL_PHASE *c* with WINDOW_PHASE *p* gives fine phase (*c* - *p*) mod 12, and the hit belongs to the window that holds sample *e* of `Calibration`_.

The ToA of a hit is its fine phase, a 4-bit value from 0 to 11.
It is stored only when TOT_CTRL.toa was 1 when the hit's staging row was allocated, because a staging row takes TOT_CTRL.toa with the ToT mode and knee.
The code 15 stands for a hit stored without ToA, and the codes 12 to 14 are never used.

Region buffering
----------------

Each region has three staging rows, a latency buffer of ``NUM_ENTRIES`` entries (24 by default) and a pool of ``NUM_SLOT_ROWS`` slot rows (24 by default) of eight 4-bit slots.
A staging row holds a hitmap, a ToT and a ToA per pixel, and the ToT mode, knee and ToA enable that it took at allocation.
All its decisions are made once per BC on clk_bx.
The rules below are stated for the region's BC *t*, and the region handles the hits of window *w* = *t* - 3 in BC *t*.

In each BC the region takes these steps in order.
Each step sees the results of the steps before it in the same BC, except that the drain (step 3) and the region's lines to the column (pending and ready) use the rows and entries as they stand at the start of the BC.
The read hold margin keeps every read at least ten BCs after the match of its trigger, so the exception is never seen at the ports.

1. **Trigger match.** The trigger broadcast of this BC, if any, is compared with every staging row and every waiting entry (`Trigger timing`_).
   A row or entry of the named BC that is not yet triggered takes the tag and becomes triggered.
   If the trigger carries the discard flag, a matched entry is freed and its hits are counted TAG_REFUSED, and a matched row is marked to be dropped.
   A triggered row or entry ignores later triggers, and so does a row marked to be dropped.
   A row marked by a discard trigger is not pending for any read.
2. **Expiry.** An untriggered entry whose age exceeds the trigger window is freed.
   An untriggered row whose age exceeds the trigger window is marked to be dropped.
   The age of a row or entry of BC *w* in the region's BC *t* is *t* - *w*, and the trigger window is *L* + *K* (`Trigger timing`_).
   Expired hits are not triggered and are never counted.
3. **Drain.** If the column grants the region (`Core column readout`_), it sends one beat of its triggered entry of the current read tag, the oldest one when it holds several (`Region order`_).
   An entry with *r* slot rows is sent as max(*r*, 1) beats in consecutive grants, beat *k* with slot row *k*, so an entry without slot rows sends one beat.
   After its last beat the entry and every one of its slot rows are freed.
4. **Retire.** Of the staging rows that are ready, the oldest one leaves staging.
   A row is ready when the measurement of each of its pixels has ended, and not before the BC after its allocation.
   A row marked to be dropped leaves without writing an entry; if it was marked by a discard trigger, its hits are counted TAG_REFUSED.
   Otherwise it needs one free entry and *r* = ceil(hits x fields / 8) free slot rows, where fields is the number of 4-bit fields that the row stores per hit (below).
   If they are free it writes the entry, counts its hits as written, and takes the lowest free entry and the *r* lowest free slot rows.
   If not, the row is dropped and all its hits are counted BUFFER_FULL.
5. **Allocate.** The leading edges of window *w* take the lowest free staging row, including a row that left in step 4 of the same BC.
   If no row is free, every one of these edges is lost and counted STAGING_FULL.
   ToT counting of window *w* is done for every pixel at this step.

An entry or slot row freed in BC *t* (steps 1 to 3) can be taken again in BC *t* + 1, not in BC *t*.
A staging row that leaves in BC *t* can be taken in BC *t*.
A row that is still in staging, or that leaves staging in the BC of a trigger, is matched like an entry, so every trigger finds the hits of its BC wherever they are.

A row stores a ToT field per hit unless its ToT mode is binary, and a ToA field per hit when its ToA enable was set, so it stores 0, 1 or 2 fields per hit.
These two bits are the entry's *layout*.
The compressor packs the fields in the order in which they are sent: the ToT fields of the hits in ascending pixel order, then their ToA fields in ascending pixel order.
Field *k* of this sequence (from 0) goes into slot *k* mod 8 of the entry's slot row floor(*k* / 8), so an entry takes up to two slot rows without ToA and up to four with it (a region with all 16 pixels hit).
Pixel *i* of a region (0 to 15) is region pixel row floor(*i* / 4) and region pixel column *i* mod 4, counted from the periphery and from the left.

STAGING_FULL and BUFFER_FULL count every hit lost at that point, triggered or not, because the region cannot know yet whether it will be triggered.

Trigger timing
--------------

The trigger latency *L* is the value of register LATENCY in force, from 16 to 1,023 (in streaming mode the value latched at mode entry, `Mode changes`_).
A trigger names a BC on the command input (`Trigger command`_).
A trigger named at command BC *c* selects the hits of window *w* = *c* - *L*.

The trigger reaches every region at the same BC, *K* = 14 BCs after it was named, so the regions see it in their BC *c* + *K* = *w* + *L* + *K*, when the hits of window *w* have age *L* + *K*.
Untriggered hits of window *w* expire one BC later, in BC *w* + *L* + *K* + 1.
A hit is therefore never freed before its trigger could arrive, at any latency from 16 to 1,023, and the timestamp (11 bits) wraps far outside the window.

The periphery puts a trigger on the column broadcast in BC *c* + 6, and the columns pass the broadcast to every region 8 BCs later.
An owner read is put on the column broadcast no earlier than BC *c* + *K* + 2 of its tag's trigger (the read hold margin), so it reaches the regions at least 10 BCs after they matched the trigger.

Command stream
--------------

Symbols and frames
~~~~~~~~~~~~~~~~~~

The command input carries 4 bits per BC (160 Mb/s).
The stream is built of 8-bit DC-balanced symbols, each with four ones and four zeros, sent most significant bit first.
Two symbols form a 16-bit frame, which lasts four BCs.
The table lists every symbol; the 68 values with four ones other than 0x0F and 0xF0 are taken in ascending order.

.. list-table::
   :header-rows: 1
   :widths: 10 10 14 30

   * - symbol
     - hex
     - bits (first sent on the left)
     - meaning
   * - D0
     - 0x17
     - 00010111
     - data, value 0
   * - D1
     - 0x1B
     - 00011011
     - data, value 1
   * - D2
     - 0x1D
     - 00011101
     - data, value 2
   * - D3
     - 0x1E
     - 00011110
     - data, value 3
   * - D4
     - 0x27
     - 00100111
     - data, value 4
   * - D5
     - 0x2B
     - 00101011
     - data, value 5
   * - D6
     - 0x2D
     - 00101101
     - data, value 6
   * - D7
     - 0x2E
     - 00101110
     - data, value 7
   * - D8
     - 0x33
     - 00110011
     - data, value 8
   * - D9
     - 0x35
     - 00110101
     - data, value 9
   * - D10
     - 0x36
     - 00110110
     - data, value 10
   * - D11
     - 0x39
     - 00111001
     - data, value 11
   * - D12
     - 0x3A
     - 00111010
     - data, value 12
   * - D13
     - 0x3C
     - 00111100
     - data, value 13
   * - D14
     - 0x47
     - 01000111
     - data, value 14
   * - D15
     - 0x4B
     - 01001011
     - data, value 15
   * - D16
     - 0x4D
     - 01001101
     - data, value 16
   * - D17
     - 0x4E
     - 01001110
     - data, value 17
   * - D18
     - 0x53
     - 01010011
     - data, value 18
   * - D19
     - 0x55
     - 01010101
     - data, value 19
   * - D20
     - 0x56
     - 01010110
     - data, value 20
   * - D21
     - 0x59
     - 01011001
     - data, value 21
   * - D22
     - 0x5A
     - 01011010
     - data, value 22
   * - D23
     - 0x5C
     - 01011100
     - data, value 23
   * - D24
     - 0x63
     - 01100011
     - data, value 24
   * - D25
     - 0x65
     - 01100101
     - data, value 25
   * - D26
     - 0x66
     - 01100110
     - data, value 26
   * - D27
     - 0x69
     - 01101001
     - data, value 27
   * - D28
     - 0x6A
     - 01101010
     - data, value 28
   * - D29
     - 0x6C
     - 01101100
     - data, value 29
   * - D30
     - 0x71
     - 01110001
     - data, value 30
   * - D31
     - 0x72
     - 01110010
     - data, value 31
   * - T1
     - 0x74
     - 01110100
     - trigger, pattern 0001
   * - T2
     - 0x78
     - 01111000
     - trigger, pattern 0010
   * - T3
     - 0x87
     - 10000111
     - trigger, pattern 0011
   * - T4
     - 0x8B
     - 10001011
     - trigger, pattern 0100
   * - T5
     - 0x8D
     - 10001101
     - trigger, pattern 0101
   * - T6
     - 0x8E
     - 10001110
     - trigger, pattern 0110
   * - T7
     - 0x93
     - 10010011
     - trigger, pattern 0111
   * - T8
     - 0x95
     - 10010101
     - trigger, pattern 1000
   * - T9
     - 0x96
     - 10010110
     - trigger, pattern 1001
   * - T10
     - 0x99
     - 10011001
     - trigger, pattern 1010
   * - T11
     - 0x9A
     - 10011010
     - trigger, pattern 1011
   * - T12
     - 0x9C
     - 10011100
     - trigger, pattern 1100
   * - T13
     - 0xA3
     - 10100011
     - trigger, pattern 1101
   * - T14
     - 0xA5
     - 10100101
     - trigger, pattern 1110
   * - T15
     - 0xA6
     - 10100110
     - trigger, pattern 1111
   * - NOOP
     - 0xA9
     - 10101001
     - command
   * - BCR
     - 0xAA
     - 10101010
     - command
   * - READ_L
     - 0xAC
     - 10101100
     - command
   * - READ_H
     - 0xB1
     - 10110001
     - command
   * - WRREG
     - 0xB2
     - 10110010
     - command
   * - RDREG
     - 0xB4
     - 10110100
     - command
   * - CAL
     - 0xB8
     - 10111000
     - command
   * - -
     - 0xC3
     - 11000011
     - invalid
   * - -
     - 0xC5
     - 11000101
     - invalid
   * - -
     - 0xC6
     - 11000110
     - invalid
   * - -
     - 0xC9
     - 11001001
     - invalid
   * - -
     - 0xCA
     - 11001010
     - invalid
   * - -
     - 0xCC
     - 11001100
     - invalid
   * - -
     - 0xD1
     - 11010001
     - invalid
   * - -
     - 0xD2
     - 11010010
     - invalid
   * - -
     - 0xD4
     - 11010100
     - invalid
   * - -
     - 0xD8
     - 11011000
     - invalid
   * - -
     - 0xE1
     - 11100001
     - invalid
   * - -
     - 0xE2
     - 11100010
     - invalid
   * - -
     - 0xE4
     - 11100100
     - invalid
   * - -
     - 0xE8
     - 11101000
     - invalid

The sync frame is 0xF0 followed by 0x0F.
It is the only place in a valid stream with eight zeros in a row, because no other symbol begins or ends with more than three zeros, so it marks the frame alignment unambiguously.

Phase pick and lock
~~~~~~~~~~~~~~~~~~~

The decoder samples ``cmd_i`` on every clk_480 edge, three samples per bit.
It tracks where transitions fall among the three sample positions and uses the sample farthest from them, so it works at any fixed phase between the command stream and clk_480.
A move of the sample pick neither drops nor repeats a bit, whichever side of a bit boundary the new pick lies on, so every bit of the stream reaches the framer exactly once.

While unlocked, the decoder looks for the sync frame at every bit position.
It locks after four sync frames in a row at the same 16-bit alignment, the second to fourth each exactly 16 bits after the one before.
A sync frame at another alignment restarts the count.
While locked, every 16 bits form a frame.
A frame is *bad* when either symbol is not in the table, when its second symbol does not fit its first (below), or when it is a continuation frame with no multi-frame command open.
A bad frame is dropped and counted in CMD_BAD_FRAMES.
After four bad frames in a row the decoder loses lock, counts it in CMD_LOCK_LOSS and searches again.
Frames seen while unlocked are neither decoded nor counted.
The host should send at least eight sync frames after a reset or a loss of lock, and a sync frame at least every 64 frames.

Commands
~~~~~~~~

The first symbol of a frame selects the command.
Data symbol D*x* carries the 5-bit value *x*; fields are packed most significant bit first into successive data symbols.

.. list-table::
   :header-rows: 1
   :widths: 14 36 50

   * - command
     - frames
     - action
   * - trigger
     - T\ *p*, D\ *b* with *b* < 16
     - Up to four triggers (`Trigger command`_).
   * - read request
     - READ_L, D\ *x* or READ_H, D\ *x*
     - Read of tag {0, *x*} or {1, *x*}.
   * - register write
     - WRREG, D(a[7:3]); D(a[2:0], d[15:14]), D(d[13:9]); D(d[8:4]), D(d[3:0], 0)
     - Writes 16-bit data *d* to address *a*. Three frames.
   * - register read
     - RDREG, D(a[7:3]); D(a[2:0], 0, 0), D(0)
     - Sends the value of address *a* as a service word. Two frames.
   * - calibration
     - CAL, D(m)
     - m[0] fires a digital injection, m[1] an analog injection (`Calibration`_).
   * - BC reset
     - BCR, BCR
     - Resets the BCID counter (`BCID`_).
   * - no-op
     - NOOP, NOOP
     - Nothing.
   * - sync
     - 0xF0, 0x0F
     - Keeps lock; no action.

A command takes effect when its last frame has been received.
Padding bits (shown as 0) are ignored.
The frames of a multi-frame command may be separated by any number of trigger frames, which are decoded as usual.
Any other frame that is not a continuation frame (a data symbol first) ends the open command, which is then dropped and counted as one bad frame, and the new frame is decoded.
A bad frame also drops the open command, and the two count as one bad frame.

Trigger command
~~~~~~~~~~~~~~~

A trigger frame T\ *p*, D\ *b* has the 4-bit pattern *p* = p[3:0] and the tag base *b*.
Frame position *i* (0 to 3) is the *i*-th BC of the frame's four BCs, and p[3 - *i*] set triggers that BC with tag {*b*, *i*}.
So T8 (pattern 1000) triggers position 0 and T15 triggers all four.

A frame starts at command BC *f* when its first bit changes in phase *s* of BC *f*, so that edge 12 *f* + *s* + 1 first samples it, with *s* from 0 to 4 (*in phase*).
Its position *i* is command BC *f* + *i*.
The decoder releases every command of an in-phase frame in phase 10 of BC *f* + 4, and the command takes effect in that cycle.
A frame whose first bit changes in phase 5 to 11 is released one BC later, so its triggers name BCs one later.
When the bit boundaries of the stream meet clk_480 edge 12 *f* + 5, so that this edge can read either value of a changed bit, the frame counts as changing in phase 4 or in phase 5 by the sample that the decoder picked (`Phase pick and lock`_).
The pick does not move while the decoder is locked, so the choice holds for every frame until the lock is lost.
Tests of trigger timing send frames in phase.
A sync frame that is not in phase is still recognized.

Tags
~~~~

The tag table has one entry per tag, free, pending or reading.
An accepted trigger moves its tag from free to pending and records the BCID of the named BC.
A trigger whose tag is not free is refused and counted in TRIG_REFUSED.
It is still broadcast, with the discard flag, so that the hits of its BC are freed and counted TAG_REFUSED.
Triggers of one frame are taken in position order, so at most one trigger reaches the matrix per BC, and consecutive BCs can be triggered with consecutive tags up to all 64.

Every read request enters the read queue in arrival order.
A read whose tag is pending moves the tag to reading and becomes the tag's *owner*.
Only an owner read is sent to the columns, and its event frees the tag.
Any other read (the tag is free or already reading) is a non-owner read: it gives an event with header and trailer, the TAG_UNKNOWN flag and no hit data, and is counted in READ_UNKNOWN.
The read queue has 64 places for owner reads, which are always enough, and 16 further places for non-owner reads.
A non-owner read gives back its place when it moves to the event builder.
A non-owner read that finds those 16 places taken is dropped and counted in READ_DROPPED, and gives no event.

A tag that stays pending for TAG_TIMEOUT BCs after its trigger reached the matrix moves to reading and enters the read queue as an owner *discard* read.
Its hits are drained from the columns and counted TAG_TIMEOUT, no event is sent, and the tag is counted in TAG_TIMEOUTS.
A later read of that tag is a non-owner read.
TAG_TIMEOUT = 0 disables the timeout.
A pending tag times out once its age, the number of BCs since BC *c* + *K*, is at or above TAG_TIMEOUT as it stands in that BC.
In each BC at most one tag of each group of eight (tags 8 *g* to 8 *g* + 7) times out, the lowest of those that are due, and the others wait for a later BC.
While TAG_TIMEOUT is unchanged no two tags become due in one BC, so every timeout fires in BC *c* + *K* + TAG_TIMEOUT.
A write that lowers TAG_TIMEOUT, or sets it from 0, can leave several tags due at once.
For example, when a write released in BC *b* leaves the twelve pending tags 24 to 35 due, they time out as 24 and 32 in BC *b* + 1, 25 and 33 in BC *b* + 2, and so on up to 31 in BC *b* + 8.
Timeouts act before any command released in the same BC, and the discard reads of one BC are queued in ascending tag order.

A tag is freed in the clk_480 cycle in which the event end of its owner event enters the block queue of the output unit, or in which the marker that ends its discard read leaves the encoder, so a trigger or frame start decided in a later cycle finds it free.
Triggers are checked against the tag table when their frame is released, in phase 10, so a trigger released in a later cycle finds the tag free.

Reads go out in queue order.
An owner read at the head of the queue is put on the column broadcast no earlier than the read hold margin allows (`Trigger timing`_), and no earlier than two BCs after the BC in which it was released.
It waits while the periphery sees the matrix in reset (`Resets`_), goes at most one per BC, and only while every column has fewer than four read tags outstanding (`Core column readout`_) and the event builder has room for it.
The event builder accepts reads, owner or not, into eight places, where each waits until the builder takes it and starts its event (`Busy and truncation`_).
The builder has room while it holds fewer than eight after the reads accepted in the same cycle.
These conditions are sampled in phase 10, and the read is offered to the event builder in phase 11.
It goes on the broadcast word loaded in phase 11 of the BC in which the event builder accepts it, so a read accepted at once goes on the broadcast of the next BC.
A read that the builder accepts later waits for it, and the next owner read is not started before phase 10 of the BC after the one in which the builder accepted the read before, so no read is lost and every broadcast word carries at most one.
An owner read carries MATRIX_RESET in its event start when the periphery saw the matrix in reset, while the read's tag was pending or reading, in any cycle before the cycle in which the builder accepts the read.
An owner read is kept off the broadcast when the periphery sees the matrix in reset in the cycle in which the builder accepts it or in a later cycle up to the phase 11 that loads its word, and its event is closed with MATRIX_RESET and no data (`Resets`_).
The event builder of the chip accepts every owner read in the cycle in which it is offered.
At the ports of the chip the flags therefore follow `Resets`_, and of the two rules above only the second applies, to a read offered in the cycle in which the periphery first sees the matrix in reset.
A non-owner read at the head goes to the event builder without the read hold, as soon as the event builder has room for it.
A non-owner read is counted in READ_UNKNOWN, and one dropped for lack of places in READ_DROPPED as well.

BCID
~~~~

The BCID counter (12 bits) counts BCs on the command timeline and wraps.
A BC reset frame that starts at command BC *f* gives BCID 0 to command BC *f* + 4.
The BCID of an event is the BCID of the triggered window *w* = *c* - *L*, counted on the same timeline as if the window were a command BC, so it is exact even when a BC reset falls between the window and its trigger.
Until the first BC reset after a periphery reset, BCIDs are unspecified.
The timestamp that labels hits inside the matrix (11 bits) is free running and is never reset by BCR.

Core column readout
-------------------

A core column holds 2 x ``NUM_REGION_ROWS`` regions.
Region *q* of a column (0 to 2 x ``NUM_REGION_ROWS`` - 1) is region row floor(*q* / 2) and region column *q* mod 2 (left is 0).
The column is a chain of segments of 16 region rows (32 regions), segment 0 next to the periphery.
Each segment has a registered repeater toward the periphery, a skid buffer of two entries (`Column flow control`_).

Every segment holds a queue of up to four read tags, in request order.
For its head tag, a segment first sends the beats of its own regions in ascending *q*, and then forwards the beats of the segment above, unchanged.
Among its own regions, the segment serves the lowest region that has the tag, whether its hits are in the latency buffer or still in a staging row.
It grants that region one beat per BC while the hits are in the buffer, and waits while they are still in staging, without serving any higher region.
A region that holds several entries of the tag in streaming mode keeps the tag until it has sent them all, so the segment grants it again for its next entry, and waits while the region is not ready (`Region order`_).
The column therefore delivers a tag's hits in ascending *q* across the whole column, which the hit format relies on.

The last beat of a column's part of a tag carries the last flag.
Every beat of an entry carries the region, the hitmap, the layout and the timestamp bits of its entry, its beat index *k* (0 to 3) and slot row *k*, so the first beat tells the number of beats and the coded size of the entry's record.
The slots after the entry's last field are 0, and so are all eight slots of the beat of an entry without slot rows.
A column with no hits for the tag sends one empty marker instead (a beat with the empty and last flags and no hits).
A column then takes its next tag.

Each column sends at most one beat per BC to its own FIFO in the periphery.
A beat sent in BC *t* is written into the FIFO in phase 1 of BC *t* + 1, at clk_480 edge 12 (*t* + 1) + 2, which ends that phase.
The FIFO holds eight beats.
The column holds eight credits after a reset, spends one per beat, and gets one back for every beat taken out of the FIFO.
The beats taken during BC *t* are returned during BC *t* + 1, and the column can spend them for beats sent in BC *t* + 2 and later.
So a column stops only when its FIFO is full.

A read tag is *outstanding* at a column from the BC it is sent to the columns until the column's last beat or empty marker for it has entered the FIFO.
A read tag is sent to the columns only while every column has fewer than four outstanding, so no segment queue can overflow.

Column flow control
~~~~~~~~~~~~~~~~~~~

On its way from a region to the FIFO a beat passes the hold stage of its own segment (one beat), the repeater of that segment and of every segment below it (two beats each), and the column output register (one beat).
The hold stage keeps the newest own beat of a segment until the segment knows whether that beat ends the column's part of the tag.
Every decision in BC *t* is taken on the state at the start of BC *t*, so a place that is freed in BC *t* can be filled in BC *t* + 1 and not earlier.

A segment takes the next read tag of its queue as its head tag in the BC after the tag reached it and after it ended the tag before, whichever is later.
It first serves its own regions and then the segment above.
In BC *t* each segment acts on its head tag as follows.

* **Grant.** While it serves its own regions, the segment grants the lowest region that has the tag if that region is ready (it holds the tag in its latency buffer, and in streaming mode no older staging row of the tag, `Region order`_), and if its hold stage is empty or its repeater holds fewer than two beats. The granted beat enters the hold stage, and the beat that was in the hold stage moves into the repeater. A lowest region that has the tag but is not ready is not granted, and the hold stage keeps its beat.
* **End of own regions.** If none of its own regions has the tag, the segment serves the segment above from BC *t* + 1.
* **Forward.** While it serves the segment above, the segment looks at the oldest beat in the repeater above. For the top segment of a column this is always an empty marker with the last flag. If there is such a beat and the segment's own repeater holds fewer than two beats, one beat moves into that repeater. If the hold stage has a beat, the held beat moves, with the last flag set when the beat above is an empty marker, and that empty marker is dropped, while any other beat above stays for a later BC. Otherwise the beat above moves unchanged. The tag ends in the BC in which the beat that moves carries the last flag.
* **Send.** Segment 0 moves the oldest beat of its repeater into the output register if the column holds a credit, and spends the credit. The register writes the beat into the FIFO in phase 1 of BC *t* + 1.

The oldest beat of a repeater can leave it in the BC in which another beat enters it.

Without backpressure, a beat granted in BC *g* is sent in BC *g* + 2 if the segment grants again in BC *g* + 1.
The last own beat of a tag in the top segment, granted in BC *g*, is sent in BC *g* + 3, the tag ends in BC *g* + 2 and the next tag can be granted from BC *g* + 3.
A top segment without own hits for a tag moves the empty marker into its repeater in the second BC of the tag and takes its next tag two BCs after its first.

Event building
--------------

The event builder handles reads in read-queue order, one event at a time.
For an owner read it sends an event start, then takes core columns 0 to ``NUM_CORE_COLS`` - 1 in order, each up to its last beat, and then sends an event end.
A column whose FIFO head is the empty marker of the current tag is passed over without costing a cycle, and at most one clk_480 cycle is lost when the builder moves to a column with hits.
Events stream through the builder and the encoder and are never stored whole, so the size of an event is not limited.

For a non-owner read it sends an event start and an event end with TAG_UNKNOWN and no data.
For a discard read it drains the tag from every column, counts the hits TAG_TIMEOUT per column, and sends nothing.

Busy and truncation
~~~~~~~~~~~~~~~~~~~

The output unit holds a queue of 128 blocks in front of the lanes.
Busy is set when the number of blocks in the queue is at or above BUSY_HIGH and cleared when it is at or below BUSY_LOW; in between it keeps its value.
Busy drives ``busy_o`` and follows the queue level one cycle later (`Cycle timing of the periphery`_, row busy).
The event builder takes reads one at a time; BUSY, ENC_CTRL.tot_suppress and SIZE_CAP are sampled in the cycle in which it takes the read, and the event start carries the BUSY flag.
So the first event to carry BUSY is the first whose read is taken in a cycle in which ``busy_o`` is high.

An event whose header carries BUSY is truncated at SIZE_CAP data blocks.
Its region records are coded in order until the first record whose coded bits would end beyond SIZE_CAP x 64 bits of hit data.
That record and every later record of the event are dropped, their beats are still drained from the columns, and their hits are counted TRUNCATED in their core column.
A record is kept or dropped whole, with all its beats, and its hits are counted once, as delivered, TRUNCATED or TAG_TIMEOUT.
The event end carries the TRUNCATED flag when at least one record was dropped.
In a clustered event the cap keeps or drops items of runs instead of records (`Size cap and counting`_).
Lane backpressure therefore reaches the columns only through full FIFOs.

Output data
-----------

Event blocks
~~~~~~~~~~~~

Each event is sent as an event start block, the data blocks of its hit data, and an event end block.
Blocks are 64b/66b blocks: a 2-bit sync header and a 64-bit payload.
A data block has sync header 01 and 64 bits of hit data.
A control block has sync header 10, and payload bits 7:0 give its type.
Unused payload bits are 0.

.. list-table::
   :header-rows: 1
   :widths: 16 8 76

   * - block
     - type
     - payload fields
   * - idle
     - 0x1E
     - none
   * - alignment
     - 0x4B
     - [9:8] lane index, [11:10] LANES.count, [31:16] alignment sequence number
   * - event start
     - 0x78
     - [13:8] tag, [27:16] BCID, [28] BUSY, [29] TAG_UNKNOWN, [30] MATRIX_RESET, [31] TOT_PRESENT, [32] STREAM, [34:33] frame length code, [35] TOA_PRESENT, [36] CLUSTERED
   * - event end
     - 0xB4
     - [13:8] tag, [31:16] number of hits in the data, [38:32] valid bits of the last data block (0 when there is none), [40] TRUNCATED, [41] MATRIX_RESET, [42] TAG_UNKNOWN, [59:44] number of data blocks
   * - service
     - 0xD2
     - [15:8] kind (0x01 register read, 0x02 monitor word), [31:16] index, [63:32] value

TOT_PRESENT is the inverse of ENC_CTRL.tot_suppress, and TOA_PRESENT is TOT_CTRL.toa, both sampled with BUSY.
CLUSTERED is ENC_CTRL.cluster, sampled with BUSY, and 0 in the event of a frame (`Cluster compression`_).
STREAM is set in the event of a frame (`Streaming mode`_), whose BCID field holds the BCID of the frame's first window and whose frame length code is the latched FRAME_LENGTH.code of the frame (frame length 8 x 2^code); both are 0 in every other event.
The BCID of a non-owner event is 0.
The number of hits counts the hits in the sent data, saturating at 65,535.

Hit data
~~~~~~~~

The hit data of an event is one bit stream.
Stream bit *j* of a data block is payload bit *j* mod 64, so the first bit of the stream is payload bit 0 of the first data block.
Multi-bit fields are written most significant bit first.
The last data block is padded with zeros, and the event end gives the number of valid bits in it.

In an event without the CLUSTERED flag the stream is a sequence of region records, one per region with hits, in the order of the event: core columns in ascending order, and within a core column regions in ascending *q*.
An entry gives one record, whatever its number of beats.
In a frame event a region gives one record per window with hits, in ascending window offset, and the step of 0 codes every record of the region after its first.

.. list-table::
   :header-rows: 1
   :widths: 18 18 64

   * - field
     - bits
     - meaning
   * - new column
     - 1
     - 1 for the first record of a core column in the event (so always for the first record), else 0
   * - core column
     - 6
     - Only after new column = 1. Core column index.
   * - region
     - 1, 5 or 10; 1, 3, 5 or 11 in a frame event
     - Region *q* as a step from the previous record of the same core column (the step from -1 at a new column): ``1`` for a step of 1; ``01`` and 3 bits of step - 2 for a step of 2 to 9; ``00`` and 8 bits of *q* otherwise. In a frame event ``001`` is a step of 0, the region of the record before, and the code for any other step is ``000`` and 8 bits of *q*.
   * - window offset
     - 3 to 6
     - Only in a frame event, with log2 of the frame length bits. The window offset of the record's hits (`Frames`_).
   * - hitmap
     - 4 to 30
     - The 16-pixel hitmap as a binary tree (below).
   * - ToT
     - 4 per hit
     - Only when TOT_PRESENT. The ToT of each hit pixel in ascending pixel order, 0 for a hit stored without ToT (binary mode).
   * - ToA
     - 4 per hit
     - Only when TOA_PRESENT. The ToA of each hit pixel in ascending pixel order, 15 for a hit stored without ToA.

Stored fields that the event does not send are dropped, so a record carries ToT, ToA, both or neither, and its coded size depends only on its hitmap, its place in the event and the event's flags.
A clustered event sends run records instead (`Run records`_).

The hitmap tree splits the 16 pixels in halves four times: pixels 0 to 7 and 8 to 15 (region pixel rows 0 and 1, and 2 and 3), then each pixel row, then pixel columns 0 and 1, and 2 and 3, then single pixels.
Every split whose node has at least one hit writes a code for its two halves: ``0`` when only the first half has hits, ``10`` when only the second has, and ``11`` when both have.
The codes are written depth first, the first half before the second, and a half without hits writes nothing below it.
A region with one hit in pixel 0 writes ``0000``, and a region with all 16 pixels hit writes fifteen codes ``11``.

Output lanes
~~~~~~~~~~~~

The block stream is one sequence of block slots, and slot *k* goes to lane *k* mod *N*, where *N* is 1, 2 or 4 (register LANES).
In each slot the output unit sends, in order of priority:

1. an alignment block, in every slot of an alignment stripe;
2. a service block, in a reserved slot when a service word is pending;
3. the next block of the block queue;
4. a service block when a service word is pending;
5. an idle block.

A stripe is the *N* slots from a slot *k* with *k* mod *N* = 0.
The first stripe after a periphery reset or a change of LANES is an alignment stripe.
A change of LANES is a write that changes its value, from 2 to 3 included, and a write of the value that LANES holds changes nothing.
A later stripe is an alignment stripe when the last alignment stripe lies *A* stripes or more before it, where *A* is ALIGN_PERIOD in the cycle in which lane 0 of the stripe before it is decided (a value below 2 acts as 2, so data always has slots).
While ALIGN_PERIOD is unchanged this is the first stripe of every group of *A* stripes.
After a reset or a change of LANES the slot count *k* restarts at 0.

A slot is reserved for service data when *R* - 1 slots or more have been decided since the last reserved slot, or since the slot count restarted, where *R* is SERVICE_RATIO in the cycle the slot is decided (a value below 2 acts as 2).
Every slot of the active lanes counts, alignment slots included.
While SERVICE_RATIO is unchanged this is every slot with *k* mod *R* = *R* - 1, and after a write the next reserved slot comes at most *R* - 1 slots after the last one.
All blocks of an alignment stripe carry the same sequence number, which counts alignment stripes since the periphery reset, starting at 0 and wrapping at 16 bits; a change of LANES does not restart it.
A receiver aligns the lanes by this number, so it removes any lane skew shorter than half of ALIGN_PERIOD stripes; with the default of 64 that is 32 blocks per lane, or 550 ns.

Each lane scrambles the 64 payload bits of each block with the self-synchronizing scrambler of IEEE 802.3 clause 49, x^58 + x^39 + 1, in payload bit order 0 to 63; the sync header is not scrambled.
Scrambled bit *s* = *d* xor *s*\ (-39) xor *s*\ (-58), where *s*\ (-*i*) is the scrambled bit sent *i* payload bits earlier on that lane.
Each scrambler starts from all ones after a periphery reset.

Each lane sends the block's sync header bit 0 first, then bit 1, then scrambled payload bits 0 to 63, and the gearbox puts these 66 bits on ``lane_data_o`` eight at a time, bit 0 of each byte first.
A data block's sync header is sent as 0 then 1, and a control block's as 1 then 0.
Four blocks fill exactly 33 cycles, and after a periphery reset each lane starts with a block boundary at bit 0.
Lanes that are not active send zeros, and their scramblers hold their state.

Service data
~~~~~~~~~~~~

A register read (RDREG) gives a service word of kind 0x01 with the address as index and the 16-bit value.
Register reads are sent in command order and before any monitor word that is pending at the same time.
Up to four register reads wait for a service slot; a further read is dropped and counted in RDREG_DROPPED.
While MON_CTRL.enable is set, the monitor sends monitor words (kind 0x02) continuously, one at a time, cycling through: for each core column in ascending order, its six counters (`Monitoring`_) with index 8 x column + counter; then the fill histogram bins with index 0x8000 + bin.
At most one monitor word is offered per BC, from phase 1.
A monitor word carries the value its counter had at the end of the BC before the one in which the output unit takes it, which is the cycle in which its slot is decided (`Cycle timing of the periphery`_).
While a word waits for a slot, its value is refreshed in every phase 0.
Clearing MON_CTRL.enable still sends the word already offered, and setting it again restarts the cycle at column 0, counter 0.

Registers
---------

Registers are 16 bits wide at 8-bit addresses.
A write to a read-only or unused address is ignored.
A read of an unused address returns 0, and a read of a write-only register returns 0.
Fields not listed read as 0.
The register header ``sw/jr_regs.h`` and the table below are generated from ``sw/regs.csv``.

.. include:: registers.rst

Commands act in stream order, so a register read that follows a write of the same address returns the written value, and a counter read returns the count at the BC in which the read command takes effect.
STATUS.locked, STATUS.busy and STATUS.matrix_reset are sampled in the cycle after the read is released, phase 11 of the BC of its release.
STATUS.busy is then the value of ``busy_o`` in that cycle, and STATUS.matrix_reset is 1 when the periphery sees the matrix in reset in that cycle (`Resets`_).
The global registers are triplicated with voting and self-correction, so a single upset in one copy is corrected within one clk_480 cycle and never seen at the outputs.

Command and trigger state
-------------------------

Command and trigger state is every register of the command decoder, the trigger and tag logic, the BC timer and the calibration unit whose value lives longer than the BC in which it is written.
Every such register is triplicated like the global registers.
Each of its three copies votes with the other two and reloads from its own vote in every clk_480 cycle, so an upset in one copy is corrected at the next clk_480 edge and changes no event, counter, tag state or register read.
An upset in two copies of one bit is not corrected.

The arrays of the trigger unit (BCR history, per-tag trigger data and read queue places) are triplicated in the same way.
Every copy of every entry reloads from its own vote in every cycle, and each read port takes the vote of the three copies.
A single upset in an array is therefore repaired at the next clk_480 edge, whether or not the entry is in use, and stays latent for less than one clk_480 cycle.

The table below lists the state of these units and how each part is protected.
The registers that are not triplicated are rewritten within one BC, or are read only within one BC of being written, so an upset in one of them can change at most the command, trigger, read or injection that it carries in that BC.

.. list-table::
   :header-rows: 1
   :widths: 44 14 42

   * - state
     - unit
     - protection
   * - BC phase and the flag that the phase was found (``u_bx_timer.u_phase``)
     - BC timer
     - Triplicated.
   * - Timestamp counter (``u_bx_timer.u_ts``)
     - BC timer
     - Triplicated.
   * - BC toggle on clk_bx, its reset synchronizers and its two samples on clk_480
     - BC timer
     - Single. The toggle is rewritten every BC and the samples every cycle, and they are read only until the phase is found after a periphery reset.
   * - BC start strobe
     - BC timer
     - Single, rewritten every cycle.
   * - Sample position within a bit, bit count of the 16-bit phase window, transition counts of the three gaps, and the chosen sample position (``u_cmd.u_sampler.u_state``)
     - command decoder
     - Triplicated.
   * - Input synchronizer, previous sample, settle flag, bit strobe and bit
     - command decoder
     - Single, rewritten every cycle.
   * - Frame shift register (``u_cmd.u_framer.u_shift``)
     - command decoder
     - Triplicated.
   * - Lock flag, sync frame count and bit count within the frame (``u_cmd.u_framer.u_lock_state``)
     - command decoder
     - Triplicated.
   * - Frame register, frame strobe and shift strobe
     - command decoder
     - Single. The frame is read only in the cycle after it is written, and the strobes are rewritten every cycle.
   * - Symbol classes of the frame and their strobe
     - command decoder
     - Single. They are read only in the cycle after they are written.
   * - Open command and run of bad frames (``u_cmd.u_decode.u_decode_state``)
     - command decoder
     - Triplicated.
   * - Register address and data of an open register command (``u_cmd.u_decode.u_address``, ``u_cmd.u_decode.u_data``)
     - command decoder
     - Triplicated.
   * - Decoded action held until its release phase, and its valid flag (``u_cmd.u_decode.u_hold``, ``u_cmd.u_decode.u_hold_valid``)
     - command decoder
     - Triplicated, because an upset valid flag would release the last action a second time.
   * - Released action, bad-frame and lock-loss strobes
     - command decoder
     - Single, one-cycle strobes that are cleared in the next cycle.
   * - Injection mode, delay, width and fine phase taken at the CAL command (``u_cal.u_injection``)
     - calibration
     - Triplicated.
   * - BC count since the CAL command, busy flag and analog strobe (``u_cal.u_index``, ``u_cal.u_busy``, ``u_cal.u_strobe``)
     - calibration
     - Triplicated.
   * - Injected samples of the next broadcast word
     - calibration
     - Single, rewritten in phase 10 of every BC.
   * - Amplitude code
     - calibration
     - Single, rewritten every cycle from CAL_AMP.
   * - BCs counted after a periphery reset until reads are issued (``u_trig.u_start_count``)
     - trigger
     - Triplicated.
   * - BC counter of the periphery and its next count (``u_trig.u_bcast.u_bc_count``)
     - trigger
     - Triplicated.
   * - Trigger slots of the four coming BCs and the internal trigger of the BC before, with valid, stream and first-window marks, accepted, tag, trigger timestamp and window (``u_trig.u_bcast.u_slots``)
     - trigger
     - Triplicated.
   * - BCR and matrix reset seen in the current BC (``u_trig.u_bcast.u_seen``)
     - trigger
     - Triplicated, because an upset BCR flag would restart the BCID counter.
   * - BCID counter (``u_trig.u_bcast.u_bcid_now``)
     - trigger
     - Triplicated.
   * - BCR history word of the current 64 BCs (``u_trig.u_bcast.u_block``)
     - trigger
     - Triplicated.
   * - BCR history, 32 words of a first BCID and 64 BCR marks, and a written flag per word (``u_trig.u_bcast.u_history``, ``u_trig.u_bcast.u_block_valid``)
     - trigger
     - Triplicated array.
   * - BCs since the matrix was last seen in reset (``u_trig.u_bcast.u_since_reset``)
     - trigger
     - Triplicated.
   * - Tag states (``u_trig.u_table.u_state``)
     - trigger
     - Triplicated.
   * - Start time, BCID and matrix-reset mark of each tag (``u_trig.u_table.u_start``, ``u_trig.u_table.u_bcid``, ``u_trig.u_table.u_matrix_reset``)
     - trigger
     - Triplicated arrays.
   * - Frame fields of each tag: low six bits of the first window's timestamp, stream mark and frame length code (``u_trig.u_table.u_first_ts``, ``u_trig.u_table.u_frame_info``)
     - trigger
     - Triplicated arrays.
   * - Latency and frame length in force (``u_trig.u_stream.u_force``)
     - trigger
     - Triplicated. A held LATENCY or FRAME_LENGTH write lives only in the register until an entry write copies it here.
   * - Streaming flag and the enable seen at the end of the BC before (``u_trig.u_stream.u_mode``)
     - trigger
     - Triplicated.
   * - Running frame: its tag, whether it was accepted, and the tag of the last accepted frame (``u_trig.u_stream.u_frame``)
     - trigger
     - Triplicated.
   * - Tag search of a new frame: pending flag, free tags per group of eight, and the chosen tag (``u_trig.u_stream.u_search``, ``u_trig.u_stream.u_choice``)
     - trigger
     - Triplicated, because an upset would give the frame a tag that is not free.
   * - Read queue places with tag, owner and discard bits (``u_trig.u_queue.u_entries``)
     - trigger
     - Triplicated array.
   * - Read queue pointers, counts and head (``u_trig.u_queue.u_state``)
     - trigger
     - Triplicated.
   * - Settle count of the head, read descriptor offered to the event builder, and owner read waiting for the broadcast word (``u_trig.u_queue.u_settle``, ``u_trig.u_queue.u_issue``, ``u_trig.u_queue.u_bcast_read``)
     - trigger
     - Triplicated.
   * - Timestamp label and window of the next trigger frame
     - trigger
     - Single, rewritten every cycle.
   * - History read, BCR search and BCID of the next trigger window, and the same for the window that the stream names in the current BC
     - trigger
     - Single, rewritten every cycle.
   * - Broadcast word to the columns
     - trigger
     - Single, rewritten at the end of every BC.
   * - Frame positions decided by the tag table, the push into the read queue, and their strobes
     - trigger
     - Single. They are read only in the cycle after they are written.
   * - Scan group, ages and expiry flags of the tag timeout
     - trigger
     - Single. Each group of eight tags is scanned again in every BC.
   * - Start time, BCID, matrix-reset mark and hold flag of the tag at the queue head
     - trigger
     - Single, looked up again from the tag table every cycle.
   * - Counter strobes and the count of tags in use
     - trigger
     - Single, rewritten every cycle.

Monitoring
----------

Every core column has six 32-bit wrapping counters: 0 hits written, 1 STAGING_FULL, 2 BUFFER_FULL, 3 TAG_REFUSED, 4 TAG_TIMEOUT and 5 TRUNCATED.
They are read through MON_SEL and MON_DATA, sent as monitor words, and cleared by MON_CLEAR and by a periphery reset.
The reports of hits written, STAGING_FULL, BUFFER_FULL and TAG_REFUSED reach the periphery through adders in the column, which are padded to the depth of the full chip in every build size.
A report that a region makes in its BC *t* is therefore captured at the end of phase 0 of BC *t* + 8 and counted in that BC.
A matrix reset clears every such report that the periphery has not captured at an edge before the clk_480 edge *a* that first samples the fall of ``rst_bx_ni`` (`Resets`_).
A periphery reset clears them likewise: no report of a hit written before the matrix sees the periphery leave reset is counted.
These counts are lost with the reset, and the events of the windows involved carry MATRIX_RESET (`Resets`_).

Each BC, every column samples the occupancy (entries in use) of one of its regions, taking the regions in turn in ascending *q*.
The fill histogram counts these samples over the whole chip, one 32-bit bin per occupancy from 0 to ``NUM_ENTRIES``.
The sample that a column takes in BC *n* is the occupancy of region *q* = (*n* - *m* - 1) mod (2 x ``NUM_REGION_ROWS``) at the start of BC *n*, where BC *m* starts at the clk_bx edge that first sampled the last rise of ``rst_bx_ni`` (`Resets`_).
The periphery captures it at the end of phase 0 of BC *n* + 1 and counts it in that BC.
Only a matrix reset restarts the region pointer, and it keeps stepping through a periphery reset.
The periphery captures no sample while it is in reset or has not yet found phase 0 (`Clocks and resets`_).

The columns sample in every BC, also while the matrix is in reset.
A matrix reset turns into a bin-0 sample every sample captured at edge *a* or later, where *a* is the clk_480 edge that first samples the fall of ``rst_bx_ni``, and every sample taken up to BC *m*.
So every sample counted from the first capture at or after edge *a* up to BC *m* + 1 is 0.

Hit-OR line *h* = 2 x (*r* mod 2) + (*c* mod 2) collects the pixels (*c*, *r*) whose hit-OR enable bit is set.
``hit_or_o[h]`` is high during the twelve clk_480 cycles of BC *w* + 6 when one of these pixels, unmasked, has a leading edge in window *w*, and when HITOR_MASK bit *h* is set.

A periphery reset holds every hit-OR line low, from the clk_480 cycle that starts at the edge that first samples the fall of ``rst_480_ni`` to the last cycle of BC *e* + 15, where clk_480 edge 12 *e* + *j* first samples the rise (`Resets`_).
A leading edge seen before the reset whose BC *w* + 6 falls in that time therefore gives no pulse.
From BC *e* + 16 the lines follow the rule above again, starting with window *e* + 10, the first that the matrix records after the reset.
The hit-OR enable bits survive a periphery reset with the rest of the pixel configuration, and HITOR_MASK returns to its reset value, which enables all four lines.

A matrix reset holds every hit-OR line low from the first BC that starts at clk_480 edge *a* + 11 or later, where *a* is the edge that first samples the fall of ``rst_bx_ni`` (`Resets`_).
The pulses of the BCs before it are sent in full, and the pulses still in flight for later BCs are lost.
The lines follow the rule above again from the first window that the matrix records after the reset, but the reset clears the hit-OR enable bits, so they stay low until the configuration is loaded again (`Pixel configuration`_).

Loss counting
-------------

Every hit on a triggered BC is either delivered once, in the event of its trigger's tag, or counted once in exactly one of these counters of its core column.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - cause
     - counted when
   * - STAGING_FULL
     - A leading edge finds no free staging row. Counted for every such edge, triggered or not.
   * - BUFFER_FULL
     - A row leaving staging finds no free entry or too few free slot rows. Counted for every hit of the row, triggered or not.
   * - TAG_REFUSED
     - The hits of a BC whose trigger was refused, and of every window of a refused frame.
   * - TAG_TIMEOUT
     - The hits of a tag drained by a discard read.
   * - TRUNCATED
     - The hits of records dropped by the size cap, and in a clustered event the hits of dropped items.

The only hits that are neither delivered nor counted are those of the reset exemption (`Resets`_), those lost to a register write during traffic (`Writes during traffic`_), and those masked while a configuration chain shifts.

Resets
------

A reset of one domain alone has the effects below.
No port accepts a transfer while the logic behind it is in reset: discriminator inputs are ignored while either domain is in reset, the command input is ignored while the periphery is in reset, and the lanes send zeros.

Matrix reset (``rst_bx_ni``)
   All regions and columns are cleared as ``rst_bx_ni`` falls.
   Let *a* be the clk_480 edge that first samples the fall, and let BC *m* start at the clk_bx edge that first samples the rise.
   The matrix runs again from BC *m* + 1.
   The periphery sees the matrix in reset from cycle *a* + 1 up to and including phase 1 of BC *m* + 1, because its synchronizer takes two clk_480 edges each way.
   A beat that was not written into its column FIFO at an edge before *a* is lost with the column, so a beat sent in BC *t* is lost when *a* <= 12 (*t* + 1) + 2.
   The periphery flushes every column FIFO from cycle *a* + 1, so the event builder delivers the beats it took up to cycle *a* and no later beat.
   An event whose owner read was issued (in phase 10, `Tags`_) in cycle *a* or earlier carries the MATRIX_RESET flag in its event end when its end is sent after cycle *a* + 1 (`Cycle timing of the periphery`_, event end), and the reset does not flag its event start.
   This includes a read issued in cycle *a*, after ``rst_bx_ni`` fell.
   A region record cut by the reset after its first beat is dropped whole.
   In a clustered event the event end sends the runs still open as its item, so every hit of the records taken is sent or counted (`Runs`_).
   Every tag that is pending in cycle *a* + 1, every tag whose owner read is still in the read queue then, and every trigger whose window names a BC before BC *m* + 2 gives an event with the MATRIX_RESET flag in its event start and event end.
   No read is issued while the periphery sees the matrix in reset.
   The matrix takes reads and triggers again from BC *m* + 1.
   The discriminators are sampled again from edge 12 (*m* + 1) + 1, so every sample up to and including edge 12 (*m* + 1) reads low.
   The reset also clears the windows that the regions have sampled but not yet handled, so the samples read low from edge 12 (*m* - 2) - 1, or from edge *a* if that is earlier.
   The matrix records hits from the first window that holds sample 12 (*m* + 1) + 1, which is window *m* at WINDOW_PHASE 2 to 11 and window *m* + 1 at WINDOW_PHASE 0 and 1.
   A pulse that is still high makes a leading edge in that window, because the sample before it reads low.
   At WINDOW_PHASE 0 sample 12 (*m* + 1) is the first sample of window *m* + 1, and a pulse that is high in that sample alone makes no hit.
   Such a hit is lost to the reset, and the event of that window carries MATRIX_RESET as stated above.

Periphery reset (``rst_480_ni``)
   The tag table, the read queue, the registers, the counters, the event builder and the output path are cleared as ``rst_480_ni`` falls.
   While the matrix sees the periphery in reset, it frees every staging row and entry and clears the segment tag queues, the repeaters, the skid buffers and the column credits, which restart at eight.
   No events are sent for the tags that were in flight, and the open runs of a clustered event are cleared with the encoder.
   An event has left the chip only when the last byte of its event end block was on ``lane_data_o`` in a cycle before the clk_480 edge that first samples the fall, and the same holds for a service block.
   The matrix sees the periphery in reset from BC *f* + 1, where clk_bx edge *f* is the first to sample the fall, so from within two BCs of the fall.
   Until then it runs as usual, and the copy of LATENCY, TOT_CTRL and WINDOW_PHASE from which it takes its configuration (`Writes during traffic`_) keeps its values.
   The copy changes only with a clk_bx edge and holds the reset values of these registers from BC *f* + 1.
   Let clk_480 edge 12 *e* + *j* (*j* from 0 to 11) be the first to sample the rise, so BC *e* is the BC in which ``rst_480_ni`` rises, or the next one when it rises in phase 11.
   The periphery leaves reset at edge 12 *e* + *j* + 1 and finds the phase in BC *e* + 3 (`Clocks and resets`_).
   From then on the copy is loaded again in the last clk_480 cycle of every BC, so every later write is in force in the matrix from the BC after its release.
   The matrix sees the periphery in reset until BC *e* + 12 and running from BC *e* + 13, for every *j*, because the first broadcast word with a running timestamp must first pass the column delay line.
   It records hits from window *e* + 10, in which a pulse that is still high makes a leading edge.
   A trigger whose window names a BC before BC *e* + 11 gives an event with the MATRIX_RESET flag in its event start and event end, and no read is sent to the columns before BC *e* + 13.

Hits lost to a reset, and events cut by one, are the only exemption from loss counting; every event that could have held such hits carries the MATRIX_RESET flag, or is not sent at all after a periphery reset.
The first command after a periphery reset needs lock (eight sync frames), and the first access after a matrix reset is served normally.

Writes during traffic
---------------------

LATENCY, LANES and WINDOW_PHASE are meant to be written while no triggers are sent.

A LATENCY, TOT_CTRL or WINDOW_PHASE write released in BC *b* is in force in the matrix from the start of BC *b* + 1, because the matrix takes its configuration from a copy that is loaded in the last clk_480 cycle of every BC.
The periphery and register reads use the new value from the next clk_480 cycle.

* LATENCY: triggers decoded after the write use the new value, and expiry uses it from the BC after the write. A write while streaming is held (`Mode changes`_). Hits already in the matrix may expire before a trigger that was sent for them under the old latency, and are then lost uncounted. Nothing hangs and no entry is leaked, because expiry compares age.
* LANES: the output unit finishes the current stripe, then starts an alignment stripe on the new lanes. No block is lost.
* WINDOW_PHASE: windows *b* - 1 and later use the new phase. Window *b* - 2 is built partly with the old and partly with the new phase, so it may see one edge twice or miss one, and the ToA of a hit in it can be any code from 0 to 11.
* TOT_CTRL: rows allocated from BC *b* + 1 use the new mode, knee and ToA enable, rows already in staging keep theirs. TOA_PRESENT takes the new ToA enable at the next event start, so entries stored with and without ToA can meet in one event (`Hit data`_).
* ENC_CTRL: takes effect at the next event start.

Streaming mode
--------------

In streaming mode the chip sends every hit without trigger commands.
The periphery triggers every BC itself, groups the windows into frames of 8, 16, 32 or 64 BCs, gives each frame one tag, and reads each frame out as one event.
The matrix, the core columns, the event builder and the output path work as in triggered mode.
You select the mode with STREAM_CTRL.enable and the frame length with FRAME_LENGTH.
Like LATENCY, the mode is meant to be changed on a stopped chip, and `Mode changes`_ states what a change during traffic does.

After a periphery reset, send a BC reset at least *L* + 4 BCs before the first write that enables streaming mode, where *L* is the latency that the entry latches, because frames are placed on the BCID timeline of the windows, and BCIDs are unspecified until the first BC reset after a periphery reset.
Until the first window named by the stream has a specified BCID, the frame boundaries are unspecified too.

Frames
~~~~~~

Let *F* = 8 x 2^FRAME_LENGTH.code be the frame length and *L* the latency, both as latched at mode entry (`Mode changes`_).
Window *w* starts a frame when its BCID (`BCID`_) is a multiple of *F*.
A frame holds the window that starts it and every later window up to the next window that starts a frame.
So a frame normally holds *F* windows, and a BC reset ends the running frame early, because the window that gets BCID 0 starts a new frame.
The *window offset* of a window is its distance from the first window of its frame (0 to *F* - 1), so the BCID of every hit is the BCID of its frame's first window plus its window offset.

Streaming is in effect from the *entry BC* *c*\ :sub:`s` up to, but not including, the *exit BC* *c*\ :sub:`e`.
In every command BC *c* in that range the periphery makes one internal trigger.
It names window *w* = *c* - *L*, exactly as a trigger command at command BC *c* would, and follows the same `Trigger timing`_: it goes on the column broadcast in BC *c* + 6 and reaches the regions in their BC *c* + *K*.
The BCID of the window comes from the same BCR history as in triggered mode, so it is exact.
Each window from the first window of the stream on is therefore named exactly once, and the trigger of every window of a frame carries the frame's tag.
Window *c*\ :sub:`s` - *L* starts a frame, and so does window *c*\ :sub:`e` - *L*, which is not named.

Frame tags
~~~~~~~~~~

The periphery takes the tag of a frame in phase 11 of the command BC *c*\ :sub:`0` that names the frame's first window.
It takes the first free tag after the tag of the last accepted frame, in ascending order and wrapping from 63 to 0, so tags that are pending or reading are passed over.
After a periphery reset the first frame takes the lowest free tag, tag 0 included.
The tag table is taken as it stands in phase 11: a tag whose event end entered the block queue before that cycle is free (`Tags`_), and a tag taken by a trigger command released in phase 10 of the same BC is not.
The frame's tag becomes pending as for an accepted trigger, and the frame is counted once in TRIG_ACCEPTED.

When no tag is free, the frame is *refused*.
The trigger of every window of a refused frame carries the discard flag, even when a tag becomes free during the frame, so the hits of its windows are freed in the regions and counted TAG_REFUSED.
The frame is counted once in TRIG_REFUSED and gives no event.
The next frame looks again from the tag of the last accepted frame.
The tag field of a discard trigger is not used by the regions.

For the tag of an accepted frame, the tag table holds the BCID and the timestamp of the frame's first window, the frame length, a stream mark and the trigger time.
The trigger of the first window sets the trigger time to *c*\ :sub:`0`, and the trigger of every later window of the frame sets it again to its own command BC, so once the frame has ended it is the command BC of the frame's last window.
The read hold margin and the tag timeout count from this trigger time (`Trigger timing`_, `Tags`_), so neither acts while the frame is open.
The event builder takes the frame fields from the read, never from the registers.

Frame reads
~~~~~~~~~~~

When a frame of an accepted tag ends, the periphery queues an owner read of its tag.
This happens in the BC after the frame's last window was named, which is the BC that names the first window of the next frame, or the exit BC.
The read enters the read queue in phase 11 of that BC, after every tag timeout of that BC and every read command released in its phase 10.
It moves the tag from pending to reading and owns it, and from then on it is handled like the owner read of a read command released in that BC.
Its read hold counts from the frame's trigger time, so it reaches the regions after the trigger of the frame's last window.
A frame's tag is therefore never timed out, because its read is queued before the timeout could fire at any TAG_TIMEOUT.
A refused frame queues no read.

Commands in streaming mode
~~~~~~~~~~~~~~~~~~~~~~~~~~

A trigger position of a trigger command (`Trigger command`_) is ignored when its command BC lies in the range *c*\ :sub:`s` to *c*\ :sub:`e` - 1 of a stream.
An ignored position takes no tag, changes no tag state, is not broadcast, and is counted in TRIG_IGNORED.
Positions whose command BC lies outside the stream are taken as usual, also when the frame that carries them is released during the stream.

Read commands are taken as in triggered mode, except that a read command never owns the tag of a frame.
A read command of a tag held by a frame, pending or reading, is a non-owner read (TAG_UNKNOWN, counted in READ_UNKNOWN).
A read command of a tag that a trigger command left pending is an owner read, also during a stream, and the rotation passes over that tag until it is free again.
Register access, calibration and BC reset commands act as in triggered mode.

Region order
~~~~~~~~~~~~

In streaming mode a region can hold several triggered entries and staging rows of one tag, up to one per window of the frame.
It sends them in ascending timestamp order, oldest first.
In each grant the region sends the oldest of its triggered latency-buffer entries of the read tag, the one of the earliest window.
It is *ready* for a grant when it holds such an entry and no staging row of the read tag holds an earlier window.
The region compares the 11-bit timestamps of two windows of one tag by their difference modulo 2,048, which is exact because the windows of one tag lie within one frame of at most 64 BCs, however long the read waits.
An entry sends all its beats in consecutive grants before the next entry.
The region has the tag, and the column keeps serving it (`Core column readout`_), until none of its entries and staging rows holds the tag.
Every beat carries the low six bits of its entry's timestamp, from which the event builder finds the window offset.
In triggered mode a region holds at most one entry or row of each tag, so the order changes nothing there.

Frame events
~~~~~~~~~~~~

The event builder handles a frame read like any owner read (`Event building`_), in read order, so every accepted frame gives one event.
Its event start carries the STREAM flag, the frame length code and, as BCID, the BCID of the frame's first window.
Every region record of a frame event carries its window offset, and a record can repeat the region of the record before it, for a later window (`Hit data`_).
A region's records in a frame event are in ascending window offset.
With TOA_PRESENT a frame event's records carry their ToA field like those of any event.
Busy and the size cap act on frame events as on any event (`Busy and truncation`_).
A frame without hits gives an event start and an event end, so the stream has one event per accepted frame.
A read command that is an owner read during a stream gives a triggered-mode event without the STREAM flag.

Mode changes
~~~~~~~~~~~~

The mode is decided in phase 11 of every BC *c*, after the commands released in phase 10 of that BC.

* Entry. After a write that sets STREAM_CTRL.enable, released in BC *b* while streaming is not in effect, the entry BC *c*\ :sub:`s` is the first BC *c* >= *b* + 1 in which window *c* - *L* starts a frame, provided STREAM_CTRL.enable is still 1 in that BC.
* Exit. When streaming is in effect, STREAM_CTRL.enable is 0 and window *c* - *L* starts a frame, BC *c* is the exit BC *c*\ :sub:`e`. The frame that ended with window *c* - *L* - 1 queues its read in that BC, and every frame still pending or reading is read out as usual.

So a mode write takes effect at the next frame boundary, after the read of the running frame is queued.
A write that sets STREAM_CTRL.enable while it is 0 and streaming is not in effect latches the values of LATENCY and FRAME_LENGTH in the cycle after the write, including the value of a LATENCY write that was held.
The latched latency is in force in the matrix from the start of the BC after the write, like a LATENCY write released in the same BC, and hits lost by the change are lost as by such a write (`Writes during traffic`_).
A LATENCY write released while STREAM_CTRL.enable is 1 or streaming is in effect is *held*: the register takes the value and a register read returns it, but the latency in force in the periphery and in the matrix does not change until the next entry write latches it.
FRAME_LENGTH only ever acts through the latch of an entry write.
A LATENCY write released while STREAM_CTRL.enable is 0 and streaming is not in effect acts at once, as in triggered mode.
So after an exit a held value is not in force: it comes into force at the next entry write, or when LATENCY is written again.
A write that sets STREAM_CTRL.enable again before the exit BC of a pending exit cancels the exit and latches nothing.
So the window naming never skips or repeats a window within a stream.

Entering streaming mode discards nothing: tags pending from trigger commands keep their owner reads and their timeouts.
Leaving it stops the internal triggers at the exit BC, and trigger commands are taken again for command BCs from the exit BC on.
A STATUS read released in BC *c* returns streaming = 1 when *c*\ :sub:`s` <= *c* < *c*\ :sub:`e`.

Resets during a stream
~~~~~~~~~~~~~~~~~~~~~~

A matrix reset alone does not stop the stream.
The internal triggers go on, and the rules of `Resets`_ apply to each frame as to a trigger: a frame whose tag is pending, or whose read is still in the read queue, in cycle *a* + 1, or that holds a window before BC *m* + 2, gives an event with the MATRIX_RESET flag in its event start and event end, and a frame whose read was issued in cycle *a* or earlier is closed with MATRIX_RESET in its event end only.
The hits lost to the reset are the reset exemption of `Loss counting`_.

A periphery reset alone clears STREAM_CTRL and FRAME_LENGTH with every other register, so streaming ends at once without a read of the running frame, and no event is sent for any frame in flight.
The matrix frees every staging row and entry while it sees the periphery in reset (`Resets`_), so no entry of a frame's tag is left behind.
After the reset the chip is in triggered mode.

Cluster compression
-------------------

Clusters on this chip are long along the pixel columns and narrow across them, so a cluster of a few pixels usually spans two regions of one region column and costs two region records.
With ENC_CTRL.cluster set, the encoder sends the hits of a triggered event as *runs* along the pixel columns instead of region records.
The compression is lossless: every hit is sent once with its ToT and ToA fields, or counted once, as in any event.
The matrix, the core columns and the column readout work as in any event, and an event without the CLUSTERED flag is sent exactly as without this feature.

Clustered events
~~~~~~~~~~~~~~~~

ENC_CTRL.cluster is sampled with BUSY in the cycle in which the event builder takes the read (`Busy and truncation`_), and the event start carries it as CLUSTERED, so an event is clustered whole or not at all.
A frame event of streaming mode is never clustered, and its CLUSTERED flag is 0 whatever ENC_CTRL.cluster holds.
A non-owner read sends its event start and end as in any event, with CLUSTERED as sampled.
A discard read sends nothing and is never clustered, so its records are dropped and counted TAG_TIMEOUT one record at a time, each in one packer step, whatever ENC_CTRL.cluster holds.
A write of ENC_CTRL.cluster therefore acts from the next event start, and an event already taken keeps its flag.

Runs
~~~~

Pixel column *k* (0 to 7) of core column *j* is the chip's pixel column 8 *j* + *k*.
It lies in region column floor(*k* / 4) of the core column, at region pixel column *k* mod 4, so pixel *i* of region *q* lies in pixel column 4 (*q* mod 2) + (*i* mod 4) and pixel row 4 floor(*q* / 2) + floor(*i* / 4) of its core column.

A run is a set of vertically consecutive hit pixels of one pixel column of one core column in one event, at most 16 pixels long.
It starts at a hit pixel whose pixel below is not hit, or is the last pixel of a run of 16, and it takes every hit pixel above it up to the first pixel without a hit or up to its 16th pixel.
So a hit pixel right above a run of 16 starts a new run.
A cluster wider than one pixel column gives one run per pixel column, and runs never cross a core column.

The encoder finds the runs from the region records of a core column, which arrive in ascending *q* (`Core column readout`_).
It keeps at most one *open run* per pixel column of the core column.
A record touches only the runs of its own region column, and a record *ends* a run when the run is sent, in that record's item (below).
For each of its four pixel columns, a record of region *q* does the following.

1. If the pixel column has an open run, the record continues it when the run's last pixel is in pixel row 4 floor(*q* / 2) - 1 (the top row of the region directly below in the same region column) and the record's bottom pixel of that pixel column is hit. Otherwise the record ends the open run first.
2. The hit pixels of the record's pixel column, from its bottom row up, extend the continued run or start runs. A run ends in this record when its 16th pixel is added, or when the pixel above its last pixel is a pixel of this record and is not hit.
3. A run whose last pixel is the record's top row, and that has fewer than 16 pixels, stays open for the next record of its region column.

The record that carries the column's last beat (`Core column readout`_), the *last record* of the core column's part of the event, also ends every run still open after step 3, in both region columns.
The event end ends every run that is still open, which happens only in an event cut by a matrix reset (`Resets`_), because every other event has taken the last record of each core column with hits.
So no run stays open past the last record of its core column's part, and a run that waits above a region without hits ends at the next record of its region column.

Run records
~~~~~~~~~~~

The hit data of a clustered event is a sequence of run records instead of region records, in the order of the items that hold them (below).
Within a pixel column of a core column the runs are sent in ascending row.

.. list-table::
   :header-rows: 1
   :widths: 18 18 64

   * - field
     - bits
     - meaning
   * - new column
     - 1
     - 1 for the first run record of a core column in the event (so always for the first run record), else 0
   * - core column
     - 6
     - Only after new column = 1. Core column index.
   * - pixel column
     - 3
     - The run's pixel column *k* in the core column.
   * - row step
     - 2, 5 or 10
     - The run's first pixel row minus the *reference row* of its pixel column: ``00`` for a step of 0; ``01`` and 3 bits of step - 1 for a step of 1 to 8; ``1`` and 9 bits of the step otherwise.
   * - length
     - 3 or 5
     - The number of pixels *n* (1 to 16): ``0`` and 2 bits of *n* - 1 for 1 to 4; ``1`` and 4 bits of *n* - 1 for 5 to 16.
   * - ToT
     - 4 per pixel
     - Only when TOT_PRESENT. The ToT of each pixel of the run in ascending row, 0 for a hit stored without ToT.
   * - ToA
     - 4 per pixel
     - Only when TOA_PRESENT. The ToA of each pixel of the run in ascending row, 15 for a hit stored without ToA.

The reference row of a pixel column is 0 for the first run record of that pixel column in the core column's part of the event, and after each run record it is the row above that run's last pixel.
So every step is at least 0, a run that follows a run of 16 directly has the step 0, and a receiver places every run from the stream alone.
A run record of *n* pixels takes 9 to 25 bits and 4 *n* bits for each of TOT_PRESENT and TOA_PRESENT.
A vertical cluster costs less than as region records, but some patterns cost more (a horizontal line of hits in one region gives four runs of one pixel), so busy and truncation can come earlier with clustering for such patterns.

Items
~~~~~

The runs that one record ends form that record's *item*, in ascending pixel column and, within a pixel column, ascending row.
A record that ends no run gives an empty item.
The event end of a clustered event gives the item of the runs it ends, which is empty except in an event cut by a matrix reset.
Every run of an item lies in the core column of the item's record, because the last record of a core column ends its open runs before the next core column starts.
The bits of an item are the run records of its runs in order, and its hits are the pixels of its runs.

The packer takes an item of *b* bits in max(1, ceil(*b* / 118)) steps, each taking the next 118 bits of the item (the last step takes the rest), in place of the region record (`Cycle timing of the periphery`_, packer).
The item of an event end takes ceil(*b* / 118) steps, none when it is empty, before the event end itself.

Size cap and counting
~~~~~~~~~~~~~~~~~~~~~

In a clustered event the event builder passes every record to the encoder, and the packer alone applies the size cap, per item.
In an event with BUSY, the items are sent in order until the first non-empty item whose bits would end beyond SIZE_CAP x 64 bits of hit data.
That item and every later item of the event, the item of the event end included, are dropped, and the hits of their runs are counted TRUNCATED in the item's core column.
An item is kept or dropped whole, and its hits are counted once.
Because every item after the first dropped one is dropped too, the row steps of the sent runs stay exact.
The event end's number of hits counts the pixels of the sent runs, and it carries the TRUNCATED flag when at least one non-empty item was dropped.
Counting a record's hits by its first beat (`Busy and truncation`_) applies to unclustered events only.

Meeting requests
----------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - requests
     - outcome
   * - trigger and read of one tag
     - A read that arrives before its trigger is decoded is a non-owner read (TAG_UNKNOWN). A read after the trigger owns the tag and is held until the trigger has reached the matrix.
   * - read of an unknown or already-read tag
     - Non-owner read: event with TAG_UNKNOWN, no data, in queue order. The tag's own reading is not disturbed.
   * - trigger with a tag in use
     - Refused, counted, broadcast with discard. The earlier trigger of the tag keeps it.
   * - two reads of one tag
     - The first owns it; the second is a non-owner read.
   * - register write and read of one address
     - Served in command order.
   * - BCR and trigger
     - They are in different frames; a trigger named at command BC *f* + 4 or later after a BCR frame at *f* counts from BCID 0 at *f* + 4.
   * - tag freed and new trigger of it
     - Accepted when decoded in the cycle after the trailer or later.
   * - configuration load during data taking
     - The shifted core column is masked while it shifts; its pixels make no hits.
   * - CAL and trigger
     - Independent; the injection makes hits like a pulse at the pixel.
   * - service word and data
     - Service words take the reserved slots, data the others (`Output lanes`_).
   * - trigger command during a stream
     - Each position whose command BC lies in the stream is ignored and counted in TRIG_IGNORED; the other positions are taken (`Commands in streaming mode`_).
   * - read command of a frame's tag
     - Non-owner read (TAG_UNKNOWN); the frame's own read keeps the tag.
   * - read command of a tag left pending by a trigger command, during a stream
     - Owner read, served as in triggered mode; the rotation passes over the tag until it is free.
   * - frame start with no free tag
     - The frame is refused: its windows are triggered with discard, counted once in TRIG_REFUSED, and give no event.
   * - frame start and tag freed
     - The tag is free for the frame when its event end entered the block queue before phase 11 of the frame's first BC.
   * - frame start and trigger command of one tag
     - A trigger command released in phase 10 takes its tag first, and the frame passes over it.
   * - owner read waiting for the event builder, and matrix reset
     - The read carries MATRIX_RESET in its event start when the reset was seen before the builder accepted it, and stays off the broadcast when the reset is seen from that cycle up to the loading of its word (`Tags`_).
   * - frame read and read command in one BC
     - The read command, released in phase 10, is queued first, the frame read in phase 11.
   * - BCR during a stream
     - The window that gets BCID 0 starts a new frame, so the running frame ends early.
   * - LATENCY or FRAME_LENGTH write while streaming
     - Held: register reads return the new value, and it acts at the next entry (`Mode changes`_).
   * - STREAM_CTRL write
     - Acts at the next frame boundary; the running frame is read out in full.
   * - TOT_CTRL.toa write and hits in the matrix
     - Rows allocated from the BC after the write store ToA as written. An event whose read is taken after the write carries TOA_PRESENT as written, sends code 15 for every hit stored without ToA, and drops the ToA of hits stored with it when TOA_PRESENT is 0.
   * - TOT_CTRL mode or ToA write between two rows of one region
     - Each entry keeps the layout of its own row, and every beat carries it, so the event builder reads each record's slots by its own layout.
   * - ENC_CTRL.cluster write during traffic
     - Acts at the next event start; an event taken before keeps its CLUSTERED flag, and a frame event is never clustered.
   * - records of both region columns of a core column in consecutive cycles
     - Each record touches only the runs of its own region column, so their order decides nothing; records of one region column in consecutive cycles need no hold (`Cycle timing of the periphery`_, cluster stage).
   * - size cap and a clustered item
     - The cap is decided on the whole item; the first item that would end beyond it is dropped with every later item of the event.
   * - matrix reset in a clustered event
     - The records already taken are whole; the event end ends every open run and sends them as its item, unless the cap drops it.

Cycle timing of the periphery
-----------------------------

The reference model needs the cycle of every periphery decision that changes an event or a counter.
Cycles are clk_480 cycles; phase *j* of a BC is defined in `Clocks and resets`_.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - step
     - timing
   * - command release
     - Phase 10 of BC *f* + 4 for a frame in phase (`Trigger command`_).
   * - owner read to the columns
     - In the broadcast of BC *d* + 2 or later for a read released in BC *d*, and of BC *c* + *K* + 2 or later for its trigger at command BC *c*. The conditions are checked in phase 10, and the read is offered to the event builder in phase 11 of the same BC. A read that the builder accepts in BC *n* goes on the broadcast of BC *n* + 1, and the conditions of the next owner read are checked in phase 10 of BC *n* + 1 or later (`Tags`_).
   * - non-owner read to the builder
     - A non-owner read released in cycle *d* leaves the read queue in cycle *d* + 3 or later, and no earlier than three cycles after the read before it left. It leaves only while the event builder has room, and the builder can take it from two cycles after it left. An owner read behind it can leave no earlier than five cycles after it, so it misses the phase 10 of a BC in which the non-owner read left after phase 5.
   * - beat into the FIFO
     - Phase 1 of the BC after the column sent it.
   * - credits
     - Pops of BC *t* are returned during BC *t* + 1 and spent from BC *t* + 2.
   * - event start
     - The builder takes a read in cycle *p*, samples BUSY, SIZE_CAP and ENC_CTRL in cycle *p*, and offers the event start block to the block queue in cycle *p* + 8 when nothing stalls.
   * - column grants
     - Stated in `Column flow control`_.
   * - column beats
     - An empty marker counts as a beat. The builder takes beats in column order from cycle *p* + 2. In one cycle it takes the markers at the heads of the columns up to the first column with a data beat, that column's data beat, and after a column's last beat the markers of the following columns. A beat written into a column FIFO in phase 1 can be taken from phase 2, and a beat not yet readable is taken in the first cycle it is. An entry of *r* slot rows takes max(*r*, 1) cycles, one per beat, and its record is made in the cycle its last beat is taken.
   * - event end
     - The end is sent one cycle after the cycle in which the last beat or marker of the last column was taken, and the next read is taken one cycle after the end. A partial last data block costs the packer one cycle before the event end block, not the builder. A non-owner read, or an owner read closed by a matrix reset before it was taken, is timed as if its last beat were taken in cycle *p* + 2. An owner event still waiting for beats when the periphery sees the matrix in reset in cycle *r* (cycle *a* + 1 of `Resets`_, or a later cycle of the reset) sends its end in cycle *r* + 1, with MATRIX_RESET. An owner event whose last beat was taken before cycle *r* keeps its end cycle, and its end carries MATRIX_RESET only when that cycle comes after *r*.
   * - encoder
     - The builder makes at most one item per cycle: an event start, a region record (in the cycle its last beat is taken) or an event end. An item made in cycle *x* is held in the builder's output register in cycle *x* + 1, passes a two-item input buffer, four code stages and the packer's input register, and is handled by the packer from cycle *x* + 7. A block that the packer emits in cycle *y* waits in an output buffer of four places and enters the block queue from cycle *y* + 1. So when nothing stalls, the blocks of an item made in cycle *x* enter the queue from cycle *x* + 8, and an event without data whose last marker is taken in cycle *p* + 2 sends its end block to the queue in cycle *p* + 11.
   * - packer
     - In each cycle the packer does the first of these that applies: it emits the second block completed by the part it took before; it emits a partial last data block when its input holds an event end, and keeps the end; it takes the next part of the item at its input and emits the block that the part completes, if any. An event start or end is one part, and so is a region record of at most 118 coded bits. A longer record, which only ToA makes possible, is two parts, its first 118 bits and then the rest, taken in two steps. So a record takes two steps when its header, hitmap and fields (4 bits per hit for each of TOT_PRESENT and TOA_PRESENT) exceed 118 bits, whatever it stored. In a clustered event an item of *b* bits is max(1, ceil(*b* / 118)) parts of 118 bits (the last one the rest) in place of its record, and an event end is the ceil(*b* / 118) parts of its item followed by the end itself, so it emits its partial last data block and its end block after the last part of its item. The size cap is decided, and a dropped record or item reported, on the whole record or item in its first step, and a dropped record or item takes one step however long it is. A dropped record and the start of a discard read emit nothing, and the end of a discard read emits a marker, which leaves the output buffer in the next cycle without entering the block queue. The packer emits only in a cycle that starts with a free place in the output buffer, and does nothing in a cycle in which it would have to emit and cannot. A block leaves the output buffer while the block queue holds fewer than 128 blocks.
   * - cluster stage
     - In a clustered event every record passes the builder's output register, the input buffer, the code stages and the packer's input register in the same cycles as in any event, and reaches the packer as its item (`Items`_). The runs are updated once per record as it passes the code stages, and the update of one record is complete before the next record's, so records of one region column in consecutive cycles need no hold and the stage never adds a cycle. The event end reaches the packer with the item of the runs it ends.
   * - encoder stalls
     - The code stages and the packer's input register move one place together in every cycle in which the packer takes the last part of its item or its input is empty, and all of them hold otherwise, empty stages included. When they move, the oldest item of the input buffer enters the first code stage. The builder's output register passes its item to the input buffer, and the builder takes its next step, only in a cycle that starts with that register empty or with fewer than two items in the input buffer. The held beats of an entry before its last one occupy the register but do not enter the buffer. Every cycle in which the builder cannot step delays all its later steps by one cycle.
   * - tag free
     - In the cycle the event end block enters the block queue, or the marker of a discard read leaves the output buffer; triggers released in later cycles find the tag free.
   * - busy
     - Busy in cycle *t* + 1 follows the queue level in cycle *t*, high watermark first. The level in cycle *t* counts the blocks that entered the 128-block queue before cycle *t* and had not left it before cycle *t*, and never the blocks of the encoder's output buffer.
   * - slots
     - Every stripe is decided in four consecutive cycles, one lane per cycle from lane 0 to lane 3, also when fewer lanes are active. A block leaves the queue in the cycle its slot is decided and reaches its lane four cycles later. When clk_480 edge 12 *e* + *j* first samples the rise of ``rst_480_ni`` (`Resets`_), the first stripe after the reset is decided from cycle 12 *e* + *j* + 2 and the second from cycle 12 *e* + *j* + 6. The gearboxes start in cycle *G* = 12 *e* + *j* + 10, the cycle after every lane holds the first stripe, and begin stripe *s*, counted from 0 after the reset, in cycle *G* + floor(66 *s* / 8). Stripe *s* >= 2 is decided from cycle *G* + floor(66 (*s* - 2) / 8) + 1, the cycle after the gearboxes begin stripe *s* - 2, so at most two stripes are decided ahead of them. A change of LANES leaves these cycles as they are, and the first stripe on the new lanes is the first whose lane 0 is decided after the cycle in which the write is released. A gearbox registers its output, so the byte that it makes in cycle *x*, the first one in the cycle it starts, is on ``lane_data_o`` in cycle *x* + 1.
   * - register read word
     - A register read released in cycle *d* is pending from cycle *d* + 3, so a slot decided in that cycle or later can take its service word. With the release in phase 10, that is phase 1 of the next BC.
   * - counters
     - Column reports count in the BC in which they are captured, in phase 0 (`Monitoring`_). A TAG_TIMEOUT or TRUNCATED report is made in the first cycle in which its record, or the item of a clustered event (the event end for its own item), is held in the packer's input register, with all the hits of that record or item; an empty item makes no report. The report counts in the next update of its column at least two cycles later (column *j* is updated in phase 1 + (*j* mod 8)). MON_CLEAR takes effect at the next BC start and keeps that BC's reports. EVENTS_SENT counts an event in the cycle in which its event end block enters the block queue, as the tag is freed, so a register read released in a later cycle includes it. A discard read sends no end block and is not counted.
   * - MON_DATA
     - The selected counter is sampled in phase 11 of every BC.
   * - streaming mode
     - In phase 11 of BC *c*: the mode decision (entry or exit), the tag of a frame whose first window is named in BC *c*, the read of the frame that ended with the window named in BC *c* - 1, and the trigger of BC *c*, which goes on the broadcast of BC *c* + 6. An entry write released in BC *b* latches LATENCY and FRAME_LENGTH in the next cycle, and the entry BC is BC *b* + 1 or later.
   * - frame read to the columns
     - As an owner read released in the BC in which it entered the queue, held until BC *c* + *K* + 2 of its frame's last window.

Pixel configuration
-------------------

Each pixel holds 8 configuration bits: [0] mask, [1] injection enable, [2] hit-OR enable, [7:3] trim.
Every core column has eight shift chains, one per pixel column.
Chain *k* of core column *j* runs through pixel column 8 *j* + *k* from pixel row 0 to the top, through bits 0 to 7 of each pixel, and its tail returns to the column foot.

A write to PIXCFG_DATA queues two shift steps of the selected core column (every column when PIXCFG_COL.all is set); the steps run one per BC.
In each step every chain shifts one place toward its tail, and its head takes bit *k* of the step's data byte, or its own tail bit when PIXCFG_CTRL.recirculate is set.
PIXCFG_RDATA holds the tail bits of core column PIXCFG_COL.col seen in the last two steps, the first step in bits 7:0.
So to load a column of *R* pixel rows, write 4 *R* words; the first bit shifted in ends in bit 7 of the top pixel.
To read it back without changing it, set recirculate and read PIXCFG_RDATA after each write.
The column, PIXCFG_COL.all and PIXCFG_CTRL.recirculate are taken when PIXCFG_DATA is written, and the two steps run in the next two BCs.
PIXCFG_STATUS.busy is set until they have run; a register write takes three frames, so a second PIXCFG_DATA write always finds the steps done.
The pixels of a column are masked in every window that the regions handle in a BC in which its chains shift (`Sampling window`_).

A matrix reset clears every bit to 0, and a periphery reset keeps them.
After a matrix reset you must therefore load the configuration again.
A shift step that runs in BC *t*, with its drivers loaded at clk_bx edge *t*, completes at clk_bx edge *t* + 1 even when ``rst_480_ni`` falls during BC *t*, in any phase, and no step runs after the BC in which the reset falls.
The drivers of a step are loaded at the end of phase 11 and change only with a clk_bx edge.
The shift enable of a step is held for its own BC alone, also through a periphery reset, and the data drivers are cleared at clk_bx edge *f* + 1, where clk_bx edge *f* is the first to sample the fall (`Resets`_).
The chains therefore move by whole steps, and the configuration that a periphery reset keeps is the one that the last complete step left.
A PIXCFG_DATA write whose second step had not run when the reset fell is left half done, with one byte shifted in, so you must write that word and every word after it again.
A fall that reaches the periphery as the last cycle of a BC ends can race the load of the next step, which may then run in some core columns and not in others, with a byte that mixes old and new bits, so after a periphery reset during a PIXCFG_DATA write you should load the columns that were being written again from their first word.

Calibration
-----------

A CAL frame that starts at command BC *f* fires an injection that starts at clk_480 edge *e* = 12 (*f* + 12 + CAL_DELAY) + CAL_PHASE and lasts 12 x CAL_WIDTH clk_480 cycles.
A digital injection acts as if the discriminator of every pixel with injection enable set were high from sample *e* to sample *e* + 12 x CAL_WIDTH - 1.
An analog injection drives ``cal_strobe_o`` high in the same clk_480 cycles, and the front ends of enabled pixels inject a charge set by ``cal_amp_o``.
CAL_DELAY, CAL_PHASE and CAL_WIDTH are taken when the CAL command is released.
A CAL command that arrives while an injection is pending or running is ignored, and one with m = 0 does nothing.
