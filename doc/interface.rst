======================
Mealworm-FTL interface
======================

Mealworm-FTL (``mw_top``) is the control plane of a NAND mass-memory controller.
Host data never passes through it. You give it descriptors in a DRAM ring, and it
decides where each 4 KiB unit lives, drives one die-operation port per channel,
keeps the logical-to-physical map in DRAM and writes a completion for every
command. The channel controllers move the data between DRAM and flash by their
own DMA, at the buffer addresses that the block puts into each die operation.

This document specifies what you see at the ports and registers of ``mw_top``.
It is written so that you can build a reference model and a testbench from it
without reading the RTL. Everything runs on one 64 MHz clock.

.. contents::
   :local:
   :depth: 1


Clock, reset and power
======================

.. list-table::
   :header-rows: 1
   :widths: 18 8 10 64

   * - Port
     - Width
     - Direction
     - Use
   * - ``clk_i``
     - 1
     - in
     - Single clock for the whole block (64 MHz)
   * - ``rst_ni``
     - 1
     - in
     - Active-low reset, asserted asynchronously and released synchronously to
       ``clk_i`` outside the block
   * - ``pwr_fail_i``
     - 1
     - in
     - Early power-fail warning, asynchronous. It passes a two-flop
       synchronizer, so the block sees it two to three cycles after the edge.
   * - ``irq_o``
     - 1
     - out
     - Level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``

There is one clock domain, so a reset of ``mw_top`` is a reset of the whole
block. A reset loses every volatile state, exactly like a power cut without
warning. See `Reset`_ for what you must do with the channel controllers and the
DRAM slave at the same time.


AXI4-Lite register port
=======================

The register port is an AXI4-Lite subordinate with a 12-bit address and 32-bit
data, carried in the ``axil_req_t`` and ``axil_rsp_t`` structs of ``mw_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Signal
     - Width
     - Notes
   * - ``s_axil_req_i.aw_addr``, ``aw_prot``, ``aw_valid``
     - 12, 3, 1
     - Write address. ``aw_prot`` is ignored.
   * - ``s_axil_req_i.w_data``, ``w_strb``, ``w_valid``
     - 32, 4, 1
     - Write data. ``w_strb`` must be ``4'hF``.
   * - ``s_axil_rsp_o.b_resp``, ``b_valid``, ``s_axil_req_i.b_ready``
     - 2, 1, 1
     - Write response, OKAY or SLVERR
   * - ``s_axil_req_i.ar_addr``, ``ar_prot``, ``ar_valid``
     - 12, 3, 1
     - Read address. ``ar_prot`` is ignored.
   * - ``s_axil_rsp_o.r_data``, ``r_resp``, ``r_valid``, ``s_axil_req_i.r_ready``
     - 32, 2, 1, 1
     - Read data and response
   * - ``s_axil_rsp_o.aw_ready``, ``w_ready``, ``ar_ready``
     - 1 each
     - Ready outputs, low during reset

The port handles one read and one write at a time, and a read and a write can be
in progress together. It accepts the write address and the write data
independently, in either order or in the same cycle. Once it holds both, it
performs the write and raises ``b_valid``. It accepts no new address or data
until the B beat has been taken. A read returns ``r_valid`` one cycle after the
AR handshake and accepts no new AR until the R beat has been taken. The low two
address bits are ignored.

Most writes and reads finish in one cycle. Three writes take longer, and their B
response waits until the effect is visible to a following read: a write of CTRL
that sets ENABLE (capacity computation and configuration check, at most 200
cycles), a write of SB_INFO_SEL (the superblock lookup) and a write of
BBT_ENTRY (until the bad-block table accepts it).

A write gets SLVERR and changes nothing in these cases:

* The address is not in the register map, or the register is read-only.
* ``w_strb`` is not ``4'hF``.
* The register is marked protected and the block is enabled (STATUS.ENABLED is 1).
* A doorbell is written while the block is disabled.
* CTRL requests FORMAT or MOUNT while ENABLE would be 0, requests both at once,
  requests FORMAT while the block is already enabled (STATUS.ENABLED is 1), or
  requests either while a format or mount is running.

A write of CTRL that sets ENABLE also gets SLVERR when the configuration check
fails. STATUS.CONFIG_ERROR is then set and the block stays disabled. A read of an
address that is not in the map returns zero with SLVERR.

``b_resp`` and ``r_resp`` are either OKAY (``2'b00``) or SLVERR (``2'b10``).


Register map
============

Offsets are byte addresses on the register port. Access types are RO (read
only), RW (reads back the value last written, BBT_ENTRY included), W1C (write one to clear), WO-S (write one starts an action, reads as
zero), RW-D (doorbell, read back as written) and RC (read only, a read clears
it). A register marked P in the last
column is protected: it can be written only while the block is disabled. Fields
not listed read as zero and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 10 22 10 50 8

   * - Offset
     - Name
     - Access
     - Content
     - Prot.
   * - 0x000
     - ID
     - RO
     - Block identifier ``0x4D57_0100``
     -
   * - 0x004
     - CTRL
     - RW, WO-S
     - Enable, format and mount
     -
   * - 0x008
     - STATUS
     - RO
     - Block state
     -
   * - 0x00C
     - IRQ_STATUS
     - W1C
     - Interrupt causes
     -
   * - 0x010
     - IRQ_ENABLE
     - RW
     - Interrupt enables
     -
   * - 0x020
     - GEOMETRY
     - RW
     - Channels, dies, planes, cell mode
     - P
   * - 0x024
     - BLOCKS
     - RW
     - Blocks per plane
     - P
   * - 0x028
     - PAGES
     - RW
     - Pages per block for TLC and PSLC
     - P
   * - 0x040
     - SQ_BASE_LO
     - RW
     - Submission ring base, bits [31:11]
     - P
   * - 0x044
     - SQ_BASE_HI
     - RW
     - Submission ring base, bits [39:32]
     - P
   * - 0x048
     - CQ_BASE_LO
     - RW
     - Completion ring base, bits [31:10]
     - P
   * - 0x04C
     - CQ_BASE_HI
     - RW
     - Completion ring base, bits [39:32]
     - P
   * - 0x050
     - SQ_TAIL
     - RW-D
     - Submission doorbell
     -
   * - 0x054
     - CQ_HEAD
     - RW-D
     - Completion doorbell
     -
   * - 0x058
     - SQ_HEAD
     - RO
     - Next descriptor the block will fetch
     -
   * - 0x05C
     - CQ_TAIL
     - RO
     - Next completion entry the block will write
     -
   * - 0x060
     - MAP_BASE_LO
     - RW
     - Map base, bits [31:12]
     - P
   * - 0x064
     - MAP_BASE_HI
     - RW
     - Map base, bits [39:32]
     - P
   * - 0x068
     - BITMAP_BASE_LO
     - RW
     - Valid bitmap base, bits [31:12]
     - P
   * - 0x06C
     - BITMAP_BASE_HI
     - RW
     - Valid bitmap base, bits [39:32]
     - P
   * - 0x070
     - SCRATCH_BASE_LO
     - RW
     - Scratch region base, bits [31:12]
     - P
   * - 0x074
     - SCRATCH_BASE_HI
     - RW
     - Scratch region base, bits [39:32]
     - P
   * - 0x080
     - META_SB
     - RW
     - Metadata superblock range
     - P
   * - 0x084
     - GC_START
     - RW
     - Free count at which GC starts
     - P
   * - 0x088
     - GC_RESERVE
     - RW
     - Free superblocks kept for GC
     - P
   * - 0x08C
     - BUCKET_SHIFT
     - RW
     - Greedy bucket shift
     - P
   * - 0x090
     - PACE_LIMIT
     - RW
     - Pacing limit per free superblock
     - P
   * - 0x094
     - PAD_TIMEOUT
     - RW
     - Cycles before a partly assembled die program or journal unit is padded
       (0 pads at once)
     - P
   * - 0x098
     - RETRY_MAX
     - RW
     - Highest read-retry level
     - P
   * - 0x09C
     - CKPT_RATE
     - RW
     - Checkpoint units per journal unit
     - P
   * - 0x0A0
     - WL_THRESHOLD
     - RW
     - Erase-count spread that starts wear leveling
     - P
   * - 0x0A4
     - MIN_MEMBERS
     - RW
     - Fewest good members of a usable superblock
     - P
   * - 0x0C0
     - JRNL_HEAD
     - RO
     - Sequence of the next journal record
     -
   * - 0x0C4
     - JRNL_DURABLE
     - RO
     - Durable journal pointer
     -
   * - 0x100 + 0x20·p
     - PART_CFG[p]
     - RW
     - Partition enable, mode, GC policy, OP_PCT
     - P
   * - 0x104 + 0x20·p
     - PART_SB[p]
     - RW
     - Partition superblock range
     - P
   * - 0x108 + 0x20·p
     - PART_MAP_BASE[p]
     - RW
     - Map index of the partition's LBA 0
     - P
   * - 0x10C + 0x20·p
     - PART_CAPACITY[p]
     - RO
     - Capacity in units, computed at enable
     -
   * - 0x110 + 0x20·p
     - PART_WPTR[p]
     - RO
     - SEQ_APPEND write pointer
     -
   * - 0x114 + 0x20·p
     - PART_FREE[p]
     - RO
     - Free superblocks of the partition
     -
   * - 0x118 + 0x20·p
     - PART_SPACE[p]
     - RO
     - Usable superblocks of the partition and the space bound
     -
   * - 0x180
     - SB_INFO_SEL
     - RW
     - Superblock window select, a write launches the lookup
     -
   * - 0x184
     - SB_INFO_COUNT
     - RO
     - Valid count of the selected superblock
     -
   * - 0x188
     - SB_INFO_CAPACITY
     - RO
     - Capacity in data units of the selected superblock
     -
   * - 0x18C
     - SB_INFO_STATE
     - RO
     - State, partition and owner of the selected superblock
     -
   * - 0x190
     - SB_INFO_ERASE
     - RO
     - Erase count of the selected superblock
     -
   * - 0x194
     - SB_INFO_MASK_LO
     - RO
     - Good-member mask bits [31:0]
     -
   * - 0x198
     - SB_INFO_MASK_HI
     - RO
     - Good-member mask bits [63:32]
     -
   * - 0x1A0
     - BBT_ENTRY
     - RW
     - Factory bad-block load window
     - P
   * - 0x200
     - STAT_HOST_READ
     - RC
     - Host units read from flash
     -
   * - 0x204
     - STAT_HOST_WRITE
     - RC
     - Host units written
     -
   * - 0x208
     - STAT_HOST_TRIM
     - RC
     - Host units trimmed
     -
   * - 0x20C
     - STAT_MAPC_HIT
     - RC
     - Map-cache hits
     -
   * - 0x210
     - STAT_MAPC_MISS
     - RC
     - Map-cache misses
     -
   * - 0x214
     - STAT_JRNL_PROG
     - RC
     - Journal units written
     -
   * - 0x218
     - STAT_CKPT_PROG
     - RC
     - Checkpoint units written
     -
   * - 0x21C
     - STAT_GC_VICTIM
     - RC
     - GC victims chosen
     -
   * - 0x220
     - STAT_GC_RELOC
     - RC
     - Units relocated by GC
     -
   * - 0x224
     - STAT_GC_CAS_FAIL
     - RC
     - GC units that were not relocated
     -
   * - 0x228
     - STAT_ERASE
     - RC
     - Erase operations
     -
   * - 0x22C
     - STAT_GC_SET_ASIDE
     - RC
     - Superblocks that GC set aside
     -
   * - 0x240 + 4·(n − 1)
     - STAT_RETRY[n]
     - RC
     - Retry reads at level n
     -
   * - 0x260 + 4·p
     - STAT_WAIT_MAX[p]
     - RC
     - Longest free-space wait of partition p
     -
   * - 0x280
     - STAT_PROG_FAIL
     - RO
     - Program failures
     -
   * - 0x284
     - STAT_ERASE_FAIL
     - RO
     - Erase failures
     -
   * - 0x288
     - STAT_LOST
     - RO
     - Units committed as lost
     -
   * - 0x28C
     - STAT_RECON
     - RO
     - Units rebuilt from parity
     -
   * - 0x2A0
     - STAT_PROG_FAIL_LIMIT
     - RW
     - Interrupt limit of STAT_PROG_FAIL
     -
   * - 0x2A4
     - STAT_ERASE_FAIL_LIMIT
     - RW
     - Interrupt limit of STAT_ERASE_FAIL
     -
   * - 0x2A8
     - STAT_LOST_LIMIT
     - RW
     - Interrupt limit of STAT_LOST
     -

The partition index p is 0 or 1, and the retry level n runs from 1 to 7.

Register fields
---------------

.. list-table::
   :header-rows: 1
   :widths: 18 10 18 10 44

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - CTRL
     - 0
     - ENABLE
     - 0
     - Writing 1 checks the configuration, computes the capacities and then
       enables the block. Writing 0 disables it at once.
   * - CTRL
     - 1
     - FORMAT
     - 0
     - Write 1 together with ENABLE while the block is disabled to start a
       format (reads as 0)
   * - CTRL
     - 2
     - MOUNT
     - 0
     - Write 1 to start a mount (reads as 0)
   * - STATUS
     - 0
     - ENABLED
     - 0
     - Configuration in use, units may run
   * - STATUS
     - 1
     - READY
     - 0
     - Format or mount has finished and host commands are accepted. It stays
       set while the block is disabled after a format or mount. Descriptors
       are fetched only while ENABLED is set as well.
   * - STATUS
     - 2
     - FORMAT_BUSY
     - 0
     - A format is running
   * - STATUS
     - 3
     - MOUNT_BUSY
     - 0
     - A mount is running
   * - STATUS
     - 4
     - MOUNT_ERROR
     - 0
     - The last mount ended with an error. Cleared when a mount starts.
   * - STATUS
     - 5
     - POWER_FAIL
     - 0
     - Synchronized ``pwr_fail_i``
   * - STATUS
     - 6
     - CONFIG_ERROR
     - 0
     - The last attempt to enable failed the configuration check. Cleared by
       the next write that sets ENABLE.
   * - STATUS
     - 7
     - BBT_READY
     - 0
     - The bad-block table has finished clearing and accepts loads
   * - STATUS
     - 9:8
     - SPACE_ERROR
     - 0
     - Bit 8 + p is set when the last attempt to enable failed the space
       bound of partition p. Cleared by the next write that sets ENABLE. Stays
       clear when one of the first four configuration checks failed.
   * - IRQ_STATUS, IRQ_ENABLE
     - 0
     - COMPLETION
     - 0
     - A completion entry has been written
   * - IRQ_STATUS, IRQ_ENABLE
     - 1
     - FORMAT_DONE
     - 0
     - A format has finished
   * - IRQ_STATUS, IRQ_ENABLE
     - 2
     - MOUNT_DONE
     - 0
     - A mount has finished, with or without error
   * - IRQ_STATUS, IRQ_ENABLE
     - 3
     - ERROR
     - 0
     - A mount has finished with an error
   * - IRQ_STATUS, IRQ_ENABLE
     - 4
     - POWER_FAIL
     - 0
     - ``pwr_fail_i`` has risen (after synchronization)
   * - IRQ_STATUS, IRQ_ENABLE
     - 5
     - NO_SPACE
     - 0
     - A write unit was refused for lack of free space
   * - IRQ_STATUS, IRQ_ENABLE
     - 6
     - STAT_LIMIT
     - 0
     - A statistics total has reached its limit (see `Statistics`_)
   * - IRQ_STATUS, IRQ_ENABLE
     - 7
     - SPACE_LOW
     - 0
     - PART_SPACE.BELOW of a partition has been set
   * - GEOMETRY
     - 3:0
     - CHANNELS
     - 8
     - Channels in use, 1 to 8
   * - GEOMETRY
     - 6:4
     - DIES_PER_CH
     - 4
     - Dies per channel, 1 to 4
   * - GEOMETRY
     - 9:8
     - PLANES
     - 2
     - Planes per die, 1 or 2
   * - GEOMETRY
     - 12
     - CELL_MODE
     - 0
     - 0 TLC, 1 PSLC
   * - BLOCKS
     - 11:0
     - BLOCKS
     - 2048
     - Blocks per plane, 1 to 2,048
   * - PAGES
     - 11:0
     - PAGES_TLC
     - 2048
     - Pages per block in TLC mode, 1 to 2,048
   * - PAGES
     - 27:16
     - PAGES_PSLC
     - 2048
     - Pages per block in PSLC mode, 1 to 2,048
   * - SQ_BASE_LO
     - 31:11
     - ADDR
     - 0
     - Ring base bits [31:11]. The ring is 2 KiB aligned.
   * - CQ_BASE_LO
     - 31:10
     - ADDR
     - 0
     - Ring base bits [31:10]. The ring is 1 KiB aligned.
   * - MAP_BASE_LO, BITMAP_BASE_LO, SCRATCH_BASE_LO
     - 31:12
     - ADDR
     - 0
     - Region base bits [31:12]. Regions are 4 KiB aligned.
   * - ``*_BASE_HI``
     - 7:0
     - ADDR
     - 0
     - Base bits [39:32]
   * - SQ_TAIL
     - 5:0
     - TAIL
     - 0
     - Index of the entry after the last descriptor you have written
   * - CQ_HEAD
     - 5:0
     - HEAD
     - 0
     - Index of the entry after the last completion you have consumed
   * - SQ_HEAD
     - 5:0
     - HEAD
     - 0
     - Index of the next descriptor the block will fetch
   * - CQ_TAIL
     - 5:0
     - TAIL
     - 0
     - Index of the next completion entry the block will write
   * - META_SB
     - 10:0
     - FIRST
     - 0
     - First metadata superblock
   * - META_SB
     - 26:16
     - LAST
     - 0
     - Last metadata superblock
   * - GC_START
     - 10:0
     - COUNT
     - 4
     - GC of a partition runs while its free count is at or below this value.
       The space bound refuses a value below 2.
   * - GC_RESERVE
     - 10:0
     - COUNT
     - 2
     - A host stream opens a superblock only while the free count is above
       this value and above 2
   * - BUCKET_SHIFT
     - 4:0
     - SHIFT
     - 14
     - Greedy bucket of a superblock is ``min(31, count >> SHIFT)``
   * - PACE_LIMIT
     - 15:0
     - LIMIT
     - 4096
     - Pacing debt allowed per free superblock above GC_RESERVE, in 1/1024 of
       the victim's capacity
   * - PAD_TIMEOUT
     - 15:0
     - CYCLES
     - 4096
     - Cycles a partly assembled die program or journal unit waits before it
       is padded. A value of 0 pads it at once. A journal unit is not padded
       on this timeout while an earlier journal unit is still being
       programmed. It is padded as soon as none is.
   * - RETRY_MAX
     - 2:0
     - LEVEL
     - 3
     - Read retries at levels 1 to LEVEL follow an uncorrectable read
   * - CKPT_RATE
     - 3:0
     - RATE
     - 1
     - Checkpoint units written after each journal unit
   * - WL_THRESHOLD
     - 15:0
     - SPREAD
     - 256
     - Erase-count spread that makes wear leveling nominate a superblock
   * - MIN_MEMBERS
     - 6:0
     - COUNT
     - 2
     - A superblock with fewer good members becomes BAD
   * - JRNL_HEAD
     - 31:0
     - SEQ
     - 0
     - Sequence number the next journal record will get
   * - JRNL_DURABLE
     - 31:0
     - SEQ
     - 0
     - Every record with a lower sequence is durable on flash
   * - PART_CFG[p]
     - 0
     - ENABLE
     - 0
     - Partition accepts commands
   * - PART_CFG[p]
     - 1
     - MODE
     - 0
     - 0 RANDOM, 1 SEQ_APPEND
   * - PART_CFG[p]
     - 2
     - GC_POLICY
     - 0
     - 0 GREEDY, 1 COST_BENEFIT
   * - PART_CFG[p]
     - 14:8
     - OP_PCT
     - 7
     - Over-provisioning in percent, 0 to 99
   * - PART_SB[p]
     - 10:0
     - FIRST
     - 0
     - First superblock of the partition
   * - PART_SB[p]
     - 26:16
     - LAST
     - 0
     - Last superblock of the partition
   * - PART_MAP_BASE[p]
     - 29:0
     - INDEX
     - 0
     - Map index of LBA 0
   * - PART_CAPACITY[p]
     - 30:0
     - UNITS
     - 0
     - Capacity in units. Zero for a partition that is not enabled.
   * - PART_WPTR[p]
     - 30:0
     - LBA
     - 0
     - Next LBA a SEQ_APPEND partition accepts
   * - PART_FREE[p]
     - 11:0
     - COUNT
     - 0
     - FREE superblocks in the partition's pool
   * - PART_SPACE[p]
     - 11:0
     - USABLE
     - 0
     - Superblocks of the partition in the superblock table that are neither
       BAD nor SET_ASIDE
   * - PART_SPACE[p]
     - 31
     - BELOW
     - 0
     - The last check of the space bound against USABLE failed (see
       `Enabling the block`_). Cleared by a write that sets ENABLE.
   * - SB_INFO_SEL
     - 10:0
     - SB
     - 0
     - Superblock shown by the window
   * - SB_INFO_COUNT
     - 19:0
     - COUNT
     - 0
     - Valid units
   * - SB_INFO_CAPACITY
     - 19:0
     - UNITS
     - 0
     - Data units while OPEN or later
   * - SB_INFO_STATE
     - 2:0
     - STATE
     - 0
     - 0 FREE, 1 OPEN, 2 CLOSED, 3 VICTIM, 4 RETIRING, 5 BAD, 6 SET_ASIDE
   * - SB_INFO_STATE
     - 4
     - PART
     - 0
     - Owning partition
   * - SB_INFO_STATE
     - 10:8
     - OWNER
     - 0
     - Owning stream (see `Streams`_)
   * - SB_INFO_ERASE
     - 15:0
     - COUNT
     - 0
     - Erase count
   * - SB_INFO_MASK_LO, SB_INFO_MASK_HI
     - 31:0
     - MASK
     - 0
     - Good members within the geometry, bit = member index {ch, die, plane}.
       A member retired after a failed program is clear (see `Program
       failures`_)
   * - BBT_ENTRY
     - 10:0
     - BLOCK
     - 0
     - Block index
   * - BBT_ENTRY
     - 21:16
     - MEMBER
     - 0
     - Member index {ch, die, plane}
   * - BBT_ENTRY
     - 31
     - BAD
     - 0
     - 1 marks the block bad, 0 marks it good
   * - STAT_HOST_READ
     - 31:0
     - COUNT
     - 0
     - Units of host READ commands returned by a die read, counted once each
       after any retries, uncorrectable or not. Units that read as zeros
       without a die read are not counted.
   * - STAT_HOST_WRITE
     - 31:0
     - COUNT
     - 0
     - Host write units whose map update has completed
   * - STAT_HOST_TRIM
     - 31:0
     - COUNT
     - 0
     - Units of TRIM commands, counted whole when the map update pipeline
       accepts the TRIM
   * - STAT_MAPC_HIT
     - 31:0
     - COUNT
     - 0
     - Map-cache requests of any client that found their line in the cache.
       CLEAN requests are not counted.
   * - STAT_MAPC_MISS
     - 31:0
     - COUNT
     - 0
     - Map-cache requests that did not find their line, including those that
       joined a miss already pending for the line
   * - STAT_JRNL_PROG
     - 31:0
     - COUNT
     - 0
     - Journal units handed to the metadata stream for programming
   * - STAT_CKPT_PROG
     - 31:0
     - COUNT
     - 0
     - Checkpoint units (map, bitmap, superblock table, partition and
       bad-block items) handed to the metadata stream
   * - STAT_GC_VICTIM
     - 31:0
     - COUNT
     - 0
     - Victims chosen by GC
   * - STAT_GC_RELOC
     - 31:0
     - COUNT
     - 0
     - GC units whose relocation committed
   * - STAT_GC_CAS_FAIL
     - 31:0
     - COUNT
     - 0
     - GC units that ended without a commit, because the compare failed or
       the unit could not be placed
   * - STAT_ERASE
     - 31:0
     - COUNT
     - 0
     - Erase operations completed on the die ports, from format and GC, with
       or without failure. One operation covers the planes of one die.
   * - STAT_GC_SET_ASIDE
     - 31:0
     - COUNT
     - 0
     - Victims that GC set SET_ASIDE because their count cannot reach zero
   * - STAT_RETRY[n]
     - 31:0
     - COUNT
     - 0
     - READ operations issued on the die ports at retry level n. One retry
       read covers the failed units of one plane page.
   * - STAT_WAIT_MAX[p]
     - 15:0
     - CYCLES
     - 0
     - Longest run of consecutive cycles in which a host unit of partition p
       waited at the allocator for pacing debt or a free superblock
   * - STAT_PROG_FAIL
     - 15:0
     - COUNT
     - 0
     - Programs of data or metadata that returned PROGRAM_FAIL
   * - STAT_ERASE_FAIL
     - 15:0
     - COUNT
     - 0
     - Erase operations that returned a failure status
   * - STAT_LOST
     - 15:0
     - COUNT
     - 0
     - Units that GC committed as LOST
   * - STAT_RECON
     - 15:0
     - COUNT
     - 0
     - Uncorrectable units rebuilt from the rest of their row
   * - STAT_PROG_FAIL_LIMIT, STAT_ERASE_FAIL_LIMIT, STAT_LOST_LIMIT
     - 15:0
     - LIMIT
     - 0
     - Value of the total that sets IRQ_STATUS.STAT_LIMIT. 0 disables it.

Enabling the block
------------------

You set the geometry, bases, partitions and policy registers while the block is
disabled and then write CTRL with ENABLE set. The block checks the
configuration, computes each enabled partition's capacity and only then sets
STATUS.ENABLED, after which it returns the B response. The configuration is
accepted when every one of these holds:

* 1 ≤ CHANNELS ≤ 8, 1 ≤ DIES_PER_CH ≤ 4, 1 ≤ PLANES ≤ 2, 1 ≤ BLOCKS ≤ 2048,
  1 ≤ PAGES_TLC ≤ 2048 and 1 ≤ PAGES_PSLC ≤ 2048.
* 2 ≤ MIN_MEMBERS ≤ CHANNELS × DIES_PER_CH × PLANES.
* META_SB.FIRST ≤ META_SB.LAST < BLOCKS.
* For each enabled partition, FIRST ≤ LAST < BLOCKS, OP_PCT ≤ 99, and its range
  meets neither the metadata range nor the other enabled partition's range.
* For each enabled partition, PART_MAP_BASE + PART_CAPACITY ≤ 2^30, and the map
  index ranges of two enabled partitions do not meet.
* GC_START ≥ 2, and each enabled partition holds the space bound of `Space
  bound`_ (its OP_PCT leaves room for its open superblocks, GC_START free
  superblocks and MIN_GAIN units on every other superblock).

When a check fails, the write gets SLVERR, STATUS.CONFIG_ERROR is set and the
block stays disabled. A partition that fails the space bound also sets its bit
of STATUS.SPACE_ERROR. PART_CAPACITY then reads zero for both partitions when one
of the first four checks failed, and the computed values when only the map index
check or the space bound failed.

The capacity of an enabled partition is computed with multiplies only:

.. code-block:: text

   members  = CHANNELS * DIES_PER_CH * PLANES
   pages    = PAGES_PSLC if CELL_MODE = PSLC, else PAGES_TLC
   nominal  = (LAST - FIRST + 1) * (members - 1) * pages * 4
   capacity = (nominal * (100 - OP_PCT) * 41943) >> 22

The factor 41943 / 2^22 is slightly below 1/100, so the result is never above
the exact percentage. For example 2 channels, 2 dies, 2 planes, 64 TLC pages,
superblocks 0 to 31 and OP_PCT 7 give nominal 57,344 and capacity 53,329.
Bad members are not subtracted, which is what OP_PCT is for. That example fails
the space bound with GC_START 4 (4,015 spare units against 15,104 needed), and
OP_PCT 27 is the smallest value that passes with 32 superblocks.

The block computes the space bound in the same multiply sequence, in the
equivalent form

.. code-block:: text

   GC_START >= 2  and  N > 4 + GC_START  and  (N - 4 - GC_START) * (SB_UNITS - MIN_GAIN) >= capacity

Capacity can later be lost to superblocks that become BAD or SET_ASIDE. The
superblock table keeps, for each partition, the number of its superblocks in any
other state, which you read in PART_SPACE.USABLE. While STATUS.ENABLED and
STATUS.READY are both set, the block checks the bound again whenever USABLE of an
enabled partition changes, with N replaced by USABLE and the capacity of the
enable kept. A BAD or SET_ASIDE superblock holds no space that GC can reclaim,
so it is taken out of both sides of the bound. The first check follows READY.
The result is in PART_SPACE.BELOW within 64 cycles of the change, and a check
that fails while BELOW is clear sets IRQ_STATUS.SPACE_LOW. A superblock that lost
members but stays usable counts whole, so the check overstates the present
space by the missing members of such superblocks, as the room of GC does.

Writing CTRL with ENABLE clear disables the block in the next cycle. You
should disable only while no command is outstanding (SQ_HEAD equals SQ_TAIL and
every completion has been written), because work in flight is abandoned and
only a reset returns the units to a known state. Disabling also clears
FORMAT_BUSY and MOUNT_BUSY. Enabling resets both rings to index 0 with the
completion phase at 1, and it resets SQ_TAIL and CQ_HEAD to 0.

When you disable the block while descriptor reads are still outstanding (SQ_HEAD
behind SQ_TAIL), the block discards every descriptor that has not arrived from
DRAM by the first cycle in which ENABLE is clear. A discarded descriptor is not
decoded, takes no tag and gets no completion entry, and SQ_HEAD does not count
it. This also holds when you enable the block again before those reads have
returned, because the block drops the read data of every burst it issued before
the disable. A descriptor that arrived earlier is work in flight and is
abandoned as described above.

A disable on a quiet block followed by an enable without FORMAT or MOUNT keeps
the map, the superblock table, the journal and STATUS.READY. You can use it to
change protected registers in service. The enable computes each partition's
capacity again from the new OP_PCT, and a new GC_POLICY applies from the
partition's next victim selection.

Format and mount
----------------

You start a format with the write of CTRL that enables the block, setting ENABLE
and FORMAT together while the block is disabled, so a format always begins on a
quiet block. The format then follows the successful enable. A mount can be
started in the same way or after the block is enabled. STATUS.READY rises when the format or mount has finished and
the block then fetches descriptors. STATUS never reads READY and FORMAT_BUSY
both set. A format zeroes the map entries of every
enabled partition (``PART_MAP_BASE`` up to the capacity) and the bitmap words of
the partitions' superblocks, erases every good member block of the partitions
and of the metadata range, sets each data superblock FREE (BAD when fewer than
MIN_MEMBERS members are good, or when the erase of any of its members fails) and restarts the journal and write sequences at
zero. It also empties the metadata log, so the metadata stream starts again at
META_SB.FIRST. After the erases the format writes a checkpoint copy, labelled
0, of every superblock table segment, the partition state and every bad-block
table segment, and it ends only when these copies are on flash. Their die
program is padded after PAD_TIMEOUT cycles like any other. The checkpoint then
goes on with the map segments of the first round as journal units are written
(see `Checkpoint`_). The end of the format sets IRQ_STATUS.FORMAT_DONE. A cut
before that leaves a table item without a copy, so you must format again.

A format is accepted only when the metadata range meets the rules of `Metadata
range for a format`_. The block checks them after the configuration checks of
`Enabling the block`_, in the same enable. A range that breaks one refuses the
whole write with SLVERR, sets STATUS.CONFIG_ERROR and leaves the block disabled,
and PART_CAPACITY reads the computed values. An enable without FORMAT, and so a
MOUNT, is not checked against these rules.

A format adds one to the erase count of every data superblock it erases.
Erase counts start at zero after a reset.

A format retires no single block of a data superblock: a data superblock with a
failed erase is set BAD as a whole. In a metadata superblock, the format marks
each member whose erase failed as bad in the bad-block table, and the metadata
stream skips a metadata superblock with fewer than two good members or fewer
than MIN_MEMBERS.

A mount rebuilds the state from what is on flash, as `Mount`_ describes. Its
end sets IRQ_STATUS.MOUNT_DONE, and a mount that fails also sets
IRQ_STATUS.ERROR and STATUS.MOUNT_ERROR and leaves STATUS.READY low. After a
reset you format a new array and mount a used one.

Metadata range for a format
---------------------------

The metadata log erases its oldest superblock only once N checkpoint items
started after that superblock was sealed are on flash (see `Metadata log`_).
Until then the stream holds the oldest superblock, the partly filled one in
which the round started, and enough superblocks for the round itself. The log
sizes the round by what it costs while the log is short of space, because the
log goes short before a superblock in use could fail to reach its count (see
`Metadata log`_). In that state the update pipeline appends nothing, the
checkpoint starts items without credit, the journal closes a unit early only
for a copy, and the metadata stream keeps its die program open while another
copy is on its way. Copies then go out four to
a die program, and the journal unit that a batch of four copies waits for takes
at most one more die program. The round is counted in die programs, for N items
and eight more that can be in flight at a seal or a cut, with two more for the
programs that are open when the log goes short.

A metadata program or erase failure retires the blocks of one die (see
`Metadata program failures`_). The range is sized so that every metadata
superblock can lose one die in this way and still stay in use and hold its
share of the round. The block therefore counts the die programs of data in a
row of a superblock that has lost one die. With one plane, the last die of a
row holds the parity alone and carries no data.

.. code-block:: text

   dies      = CHANNELS * DIES_PER_CH
   kept      = dies - 1 when PLANES is 2, dies - 2 when PLANES is 1
   per_sb    = kept * pages
   programs  = 2 * ceil((N + 8) / 4) + 2
   K         = ceil(programs / per_sb) + 2
   R         = META_SB.LAST - META_SB.FIRST + 1
   stream    = R - 2

N is the round size of `Checkpoint`_, taken with the capacities that the enable
has just computed, and pages follows CELL_MODE. CKPT_RATE does not enter the
rule, because the log holds the journal while it is short. The block refuses
FORMAT when any of these rules is broken:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Rule
     - Reason
   * - members - PLANES >= max(MIN_MEMBERS, 2)
     - A metadata superblock that loses one die keeps enough members for the
       stream to stay in it.
   * - stream >= K
     - The stream can hold the oldest superblock, the partly filled one and the
       die programs of a whole round.
   * - R <= 33
     - The log keeps the item count of at most 32 groups of sealed superblocks
       (see `Metadata log`_), which a range of 33 superblocks never exceeds.
   * - R * SB_UNITS < 2^23
     - Journal sequences of the range stay within 2^31 of each other, so a
       mount can order them (see `Recovery directory`_).

The format's copies of the tables count as items like those of any round, so
the log reclaims past them by the same rule and K needs no room of its own
for them.

The log holds back two superblocks of every range, the power-fail reserve and
the room in which the mount after a power-fail program restarts (see `Metadata
log`_), so the stream may use R - 2. The smallest range is therefore K + 2,
which is 5 for the smallest K of 3. A cut costs the unfilled rest of the
superblock being written and up to three items of the resumed round. When that
leaves a group of the superblocks in use short of room, the mount holds (see
`Restart in the last erased superblock`_), and a hold, which writes no journal
unit, needs about half the die programs that the rule counts for its items.

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 10 10 16

   * - Configuration
     - N
     - per_sb
     - programs
     - K
     - Smallest R
   * - Small test geometry (2 channels, 2 dies, 2 planes, 64 TLC pages, 64
       blocks, partitions of 30 and 29 superblocks at OP_PCT 7)
     - 159
     - 192
     - 86
     - 3
     - 5
   * - Full geometry (8 channels, 4 dies, 2 planes, 2,048 TLC pages, 2,048
       blocks, partitions 0 to 999 and 1,000 to 1,999 at OP_PCT 1)
     - 1,029,933
     - 63,488
     - 514,974
     - 11
     - 13

The largest range at full geometry is 16 superblocks, because 17 reach 2^23
units. The unit testbench of the register block (``make unit U=csr``) checks
the full-geometry case, the round rule on three more geometries and each of
the other three rules one step inside and one step past its limit. The
top-level test fmt_meta_range checks the small test geometry.

The check does not read the bad-block table, so it assumes that every block of
the metadata range is good. The rules hold for your array only when they also
hold with members taken as the good members of each metadata superblock after
the factory marks. A metadata superblock of one die, for example, loses every
member in its first failure. The room covers one failed die in each metadata
superblock. Each further failure in the same superblock takes another die or
the whole superblock, so you should add one superblock for each such failure
that you expect over the life of the array.

Failures beyond those that the rules count can leave fewer than five usable
metadata superblocks. The log then holds back only the superblock before the
oldest one in use, which a mount needs to restart, and keeps no reserve. In
such a range the power-fail flush has a place only while the metadata stream
has a spare (see `Power fail`_).

Superblock window
-----------------

You write a superblock index to SB_INFO_SEL. The block looks the entry up in the
superblock table and the member mask in the bad-block table, and returns the B
response only after both answers are latched, so a read that follows the B
response sees them. The SB_INFO registers keep their values until the next write
of SB_INFO_SEL. The window can be used at any time, enabled or not. The mask
shows only members that exist in the current geometry. The count and state are
those of one cycle between the write and its B response, because count updates
go on while the lookup runs.

Both lookups always answer. The superblock table serves the lookup within four
cycles, because a lookup goes ahead of the GC scan and an update of a table
entry holds the read port for two cycles at most. The bad-block table serves
its five lookup ports in turn, and it takes one extra cycle after each
allocator lookup and for each retire write of a failed program. The lookup
waits longer only while the tables clear themselves after reset (until
STATUS.BBT_READY rises) and, during a format, for the bad-block entries that
the format writes for failed metadata erases, one cycle each. Once STATUS.BBT_READY is set and no format runs, the B
response follows the address handshake of the write within 16 cycles, under
any traffic. A window lookup delays the GC scan and the GC and checkpoint
lookups of the table by one lookup at most, and never stops them, because the
port takes no new write before the B response.

Bad-block load window
---------------------

After reset the bad-block table clears itself, and STATUS.BBT_READY rises when
it has finished. You load factory bad blocks while the block is disabled, one
write of BBT_ENTRY per block and member. A write issued while the table is still
clearing waits, and its B response follows the table's acceptance. Load the
table before you format, because format reads the member masks from it. A write
of BBT_ENTRY sets the member good or bad and also cancels a retirement that a
failed program left pending on it.

Statistics
----------

The statistics registers count events for a recorder's firmware. Only a reset
clears them all, and enable, format and mount leave them alone. Events are
counted whether the block is enabled or not.

The counters at 0x200 to 0x268 are clear-on-read (RC). A read returns every
event up to two cycles before the cycle of its AR handshake and restarts the
count in that cycle, so the events of the last cycle before the handshake and
later are returned by the next read. No event is lost or counted twice, and you
get a running total by adding up your reads. A counter sticks at all ones
(``0xFFFF_FFFF``) instead of wrapping, so a saturated value tells you that
you read too rarely.

STAT_WAIT_MAX[p] holds the longest wait since its last read, in cycles, and
sticks at 65,535. A wait still running when you read it is reported again, at
its full length, by a later read.

The totals at 0x280 to 0x28C count rare failures from reset. They are read
only, a read does not clear them, and they stick at 65,535. Each of the first
three has a limit register. The event that brings a total up to a nonzero
limit sets IRQ_STATUS.STAT_LIMIT, which reads as set from the third cycle after
the event. For a program or erase failure the event is the response handshake
of the failed operation on the die port. A total that is already at or above its limit raises nothing, so
to be told of the next failure you write a limit above the current total.

STAT_RECON counts units rebuilt from parity. GC erases are counted in
STAT_ERASE with every other erase.


Submission and completion rings
===============================

Both rings have 64 entries. You own the submission ring tail and the completion
ring head, and the block owns the other two indexes. A ring is full when
advancing its producer index would make it equal to its consumer index, so each
ring holds at most 63 entries.

To submit, you write descriptors at ``SQ_BASE + 32 × i`` and then write the new
tail to SQ_TAIL. The block fetches the descriptors in ring order, advances
SQ_HEAD as it fetches them and may hold up to 64 commands in flight. You may
reuse a slot once SQ_HEAD has passed it. SQ_HEAD advances only when the
descriptor has arrived from DRAM, never at the issue of its read. Clearing
CTRL.ENABLE stops the fetch, and the descriptors still being read are then
discarded (see `Enabling the block`_).

The block writes each completion at ``CQ_BASE + 16 × CQ_TAIL`` and advances
CQ_TAIL when the entry's write response has returned. It then sets
IRQ_STATUS.COMPLETION. It never writes an entry while the ring is full, so you
must write CQ_HEAD after consuming entries. The phase bit of the entries is 1 on
the first pass after enable and toggles on every wrap, so you detect new entries
by their phase.

Submission descriptor
---------------------

Descriptors are 32 bytes, little endian, as ``sq_entry_t``.

.. list-table::
   :header-rows: 1
   :widths: 12 12 18 58

   * - Dword
     - Bits
     - Field
     - Meaning
   * - 0
     - 7:0
     - OPCODE
     - 0x01 WRITE, 0x02 READ, 0x03 TRIM, 0x04 FLUSH
   * - 0
     - 8
     - PART
     - Partition 0 or 1
   * - 0
     - 13:12
     - HINT
     - Stream hint: 0 default, 1 HOT, 2 COLD, 3 invalid
   * - 0
     - 31:16
     - CID
     - Command identifier, returned in the completion
   * - 1
     - 31:0
     - LBA
     - First unit, relative to the partition
   * - 2
     - 31:0
     - UNITS
     - Unit count, 1 to 65,536
   * - 3
     - 31:0
     - reserved
     - Must be zero
   * - 4, 5
     - 63:0
     - BUF
     - Host buffer address, 4 KiB aligned, below 2^40
   * - 6, 7
     - 63:0
     - reserved
     - Must be zero

Dword 0 bits 11:9 and 15:14 are reserved and must be zero too. A FLUSH must
have PART, LBA and UNITS zero and ignores BUF. A TRIM ignores BUF, and a READ
and a TRIM ignore a HINT of 0 to 2. Unit i of a READ or
WRITE is at host address ``BUF + 4096 × i``. The default hint sends WRITE units
of a RANDOM partition to the hot stream. A SEQ_APPEND partition sends every
WRITE to its cold stream, whatever the hint.

Completion entry
----------------

Completions are 16 bytes, little endian, as ``cq_entry_t``.

.. list-table::
   :header-rows: 1
   :widths: 12 12 18 58

   * - Dword
     - Bits
     - Field
     - Meaning
   * - 0
     - 15:0
     - CID
     - CID of the descriptor
   * - 0
     - 23:16
     - STATUS
     - Status code
   * - 1
     - 5:0
     - SQ_HEAD
     - SQ_HEAD when the entry was queued for writing. It can lag the SQ_HEAD
       register by several slots, so never move your copy of the head back
       to an older value.
   * - 3
     - 0
     - PHASE
     - Phase bit

Every other bit is written as zero.

Status codes
------------

The block decodes a descriptor in a fixed order and returns the first failure.
Only a command that passes every decode check executes. The 3rd to 5th checks do
not apply to FLUSH.

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - Code
     - Name
     - Returned when
   * - 0x00
     - SUCCESS
     - The command has finished without error
   * - 0x01
     - INVALID_OP
     - 1st check: OPCODE is not 0x01 to 0x04
   * - 0x02
     - INVALID_FIELD
     - 2nd check: a reserved field is not zero or HINT is 3. For WRITE, READ
       and TRIM also UNITS is 0 or above 65,536. For WRITE and READ also BUF
       bits 11:0 or 63:40 are not zero. For FLUSH also PART, LBA or UNITS is
       not zero.
   * - 0x07
     - PART_DISABLED
     - 3rd check (WRITE, READ, TRIM): PART_CFG[PART].ENABLE is 0
   * - 0x03
     - LBA_RANGE
     - 4th check (WRITE, READ, TRIM): LBA + UNITS, computed without overflow, is
       above PART_CAPACITY[PART]
   * - 0x04
     - SEQ_ERROR
     - 5th check, WRITE to a SEQ_APPEND partition only: LBA is not PART_WPTR
   * - 0x05
     - NO_SPACE
     - Execution, WRITE only: at least one unit could not get free space. The
       other units of the command were written normally.
   * - 0x06
     - MEDIA_ERROR
     - Execution, READ only: at least one unit stayed uncorrectable after every
       retry level and could not be rebuilt from its row (see Reconstruction),
       or its map entry is marked lost. The other units were delivered.

A command that fails a decode check has no effect
at all. A WRITE that passes the SEQ_APPEND check advances PART_WPTR by UNITS at
decode, so you can submit appends back to back. If one of its units then fails
with NO_SPACE, the pointer stays advanced and that unit reads as zeros.


Data path of a command
======================

A READ splits into units and looks each one up in the map. A mapped unit becomes
a die READ whose DMA address is the unit's host address. An unmapped or trimmed
unit is zero filled by the block with a 4 KiB write over ``m_axi``. The READ
completes when every unit has landed.

A READ is decoded in the cycle in which the second beat of its descriptor leaves
the ``m_axi`` port slice. If no earlier READ is still splitting, the lookup of
its first unit goes to the map cache in that same cycle, and one unit follows
per cycle. On a map-cache hit with the die's read slot and request channel
free, the first READ header is valid on the die port eight cycles after the
descriptor's last beat is accepted at ``m_axi``. A map update or a checkpoint
CLEAN line that has just entered the map cache holds the lookup for one cycle,
so the header can come one cycle later, under program traffic or on an idle die.

A WRITE splits into units that are placed in the next locations of the
partition's stream. The channel controller reads each unit's data from its host
address when it executes the program. The block acknowledges a WRITE only after
every unit has been programmed and its map update has been appended to the
journal, so the host buffer must stay unchanged until the completion. A TRIM
unmaps every unit of its range and completes when the whole range is done. A
FLUSH completes when every WRITE and TRIM fetched before it has completed and
every journal record appended by then is durable.

Streams
-------

Each partition has a hot, a cold and a GC stream, and there is one metadata
stream. Each stream has its own open superblock. Streams are numbered as below,
and the number appears as the OWNER of a superblock and in the OOB.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Partition
     - Hot
     - Cold
     - GC
     - Metadata
   * - 0
     - 0
     - 1
     - 2
     - 6 (shared)
   * - 1
     - 3
     - 4
     - 5
     - 6 (shared)

A die program that stays partly assembled for PAD_TIMEOUT cycles is filled with
pad units and issued, so a lone write is acknowledged in bounded time. Rows are
never padded. The GC stream of a partition is not padded while GC of the
partition has units to come (see `Copying valid units`_). Its PAD_TIMEOUT count
starts again in every such cycle, so its program is padded PAD_TIMEOUT cycles
after the last one. The host streams keep the plain PAD_TIMEOUT, and so does
the metadata stream except while the metadata log is short of space or a mount
holds (see `Metadata log`_).

A stream opens its next superblock when its current one reaches its last row, or
at once when it has none. A full superblock stays OPEN until the updates of its
units have been appended. A data stream may hold two OPEN superblocks (its
current one and one opened ahead or waiting for its updates) only while no
other stream of its partition holds two, so a partition holds at most four
OPEN superblocks outside failed programs. A stream that would exceed this
waits until a superblock of its partition closes. With F the partition's free
count, a stream may also open a superblock only as below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Stream
     - Opens a superblock while
   * - Hot or cold
     - F > GC_RESERVE and F > 2
   * - GC
     - F ≥ 2. F ≥ 1 while the mount collects the partition (see `Close of open
       superblocks`_), and for the first open after a program of the stream
       failed, because that open may have to take the units of the failed
       program. F ≥ 1 also while the remaining units of the partition's victims
       (see `Victim selection`_) exceed the units left to the GC stream by at
       most SB_UNITS, so GC can finish its victims and erase them.
   * - Metadata
     - its next superblock of the metadata range has been reclaimed

A unit whose stream has no superblock, none being opened and may not open one
is not left waiting when no space can come. It completes at once as below, and
otherwise it waits.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Unit
     - Condition
     - Outcome
   * - Host write unit
     - F ≤ GC_RESERVE or F ≤ 2 while GC of the partition has no victim (see
       `Pacing`_)
     - NO_SPACE completion
   * - Host write unit
     - the host stream may not open a superblock, and GC of the partition is
       stalled: each of its victims in collection ended its last pass without
       its count falling, and the GC stream has no superblock, none being
       opened and may not open one
     - NO_SPACE completion
   * - GC unit
     - F ≤ 1, or F = 0 where the stream may take the last superblock
     - ends uncommitted, and GC tries it again in a later pass

F can reach 0 without any failure, because the GC stream may take the last
free superblock for the remaining units of its victims. A free count of zero
does not end a host unit by itself. The unit waits while a victim of the
partition is being collected or waits for its erase, because that erase returns
a superblock to the pool, and it ends NO_SPACE only under one of the two host
rows above.

GC is told, for each partition, the units left to the GC stream: the data units
still unplaced in its current superblock (pad units count as placed), plus the
whole capacity of a superblock it has opened ahead. The value is 0 when the
stream holds no superblock. It falls by one for each unit placed and rises when
a superblock is opened.


DRAM master (m_axi)
===================

``m_axi`` is an AXI4 manager with 128-bit data, 40-bit addresses and 4-bit IDs,
carried in ``axi_req_t`` and ``axi_rsp_t``. It carries descriptors, completions,
zero fill, map and bitmap lines, journal records and scratch tables. ID bits
[3:2] name the client inside the block and bits [1:0] are the client's own.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - ID[3:2]
     - Client
     - Traffic
   * - 0
     - command front end
     - Descriptor reads, completion writes, zero fill
   * - 1
     - map cache
     - 32-byte line fills and write-backs of map and bitmap
   * - 2
     - journal
     - Journal ring records, format zeroing, checkpoint copies
   * - 3
     - mount
     - Recovery directory, item loads and journal replay reads, only while a
       mount runs

Every burst is INCR with AxSIZE 4 (16-byte beats), AxLEN up to 255, and never
crosses a 4 KiB boundary. Addresses are 16-byte aligned. WSTRB can be partial,
and the slave must honor it. Each client has at most 16 reads and 16 writes
outstanding. The journal client's 16 writes are shared by its ring records,
format zeroing and checkpoint copies. W beats follow the order of their AW
handshakes, and the manager presents the W beats of a burst only after its AW
handshake, so the slave must accept AW without waiting for W.

The slave may return bursts of different IDs in any order but must not
interleave the beats of two read bursts. Responses of one ID return in request
order. ``r_ready`` and ``b_ready`` can be low, and the slave must hold its beat.
The block never uses a response other than OKAY, and an error response is a
test failure.

Every ``m_axi`` output is driven from a register, and no input reaches an output
in the same cycle. Each channel passes a two-entry register slice at the port,
which adds two cycles to every DRAM round trip. A W beat is presented only after
the AW handshake of its burst has taken place at the port. ``r_ready`` and
``b_ready`` are low while ``rst_ni`` is asserted and in the first cycle after
its release, so the slave must hold any beat it presents then. After that they
are low only while the block's own slice for that channel is full.

Parity master (m_axi_par)
=========================

``m_axi_par`` is an AXI4 manager with 256-bit data, 40-bit addresses and 4-bit
IDs (``par_req_t``, ``par_rsp_t``). It reads the source units of each program,
writes parity plane pages to scratch, reads the staged members of a
reconstruction and writes rebuilt units to the requester's address. Every burst is INCR with AxSIZE 5 (32-byte beats),
AxLEN up to 127 and never crosses a 4 KiB boundary. The IDs are the parity
unit's own. The ordering rules are those of ``m_axi``.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - ID
     - Use
   * - 0
     - Reads of program source units
   * - 1
     - Writes of parity plane pages to scratch
   * - 2
     - Reads of staged reconstruction members
   * - 3
     - Writes of rebuilt units

The parity unit holds a read address until it is accepted, so the two read
streams interleave only at burst boundaries. The write channels belong to one
writer at a time. A rebuilt unit is written only while no row is being closed,
and a row close waits for a rebuilt unit's write responses.


Die-operation ports
===================

There is one die-operation port per channel, eight in all. Ports of channels at
or above CHANNELS stay idle. Each port has four valid/ready channels. A payload
stays stable while its valid is high and ready is low.

.. list-table::
   :header-rows: 1
   :widths: 26 14 10 50

   * - Signal
     - Type
     - Dir.
     - Use
   * - ``die_req_o[c]``, ``die_req_valid_o[c]``, ``die_req_ready_i[c]``
     - ``die_req_t``
     - out
     - Request: one header beat per operation, carrying the first unit
   * - ``die_unit_o[c]``, ``die_unit_valid_o[c]``, ``die_unit_ready_i[c]``
     - ``die_unit_t``
     - out
     - Unit: the remaining units of multi-unit operations
   * - ``die_rsp_i[c]``, ``die_rsp_valid_i[c]``, ``die_rsp_ready_o[c]``
     - ``die_rsp_t``
     - in
     - Response: one beat per operation
   * - ``die_runit_i[c]``, ``die_runit_valid_i[c]``, ``die_runit_ready_o[c]``
     - ``die_runit_t``
     - in
     - Read unit: one beat per unit of a READ

Request header (``die_req_t``):

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Meaning
   * - ``op``
     - 2
     - 0 READ, 1 PROGRAM, 2 ERASE, 3 STATUS
   * - ``die``
     - 2
     - Die within the channel
   * - ``plane_mask``
     - 2
     - Planes of a multi-plane PROGRAM or ERASE. A READ has the bit of its one
       plane.
   * - ``block``, ``page``
     - 11, 11
     - Block and page. ``page`` is zero for ERASE.
   * - ``retry``
     - 3
     - Read-retry level, 0 for a first read
   * - ``cell_mode``
     - 1
     - 0 TLC, 1 PSLC
   * - ``oob_only``
     - 1
     - READ returns the OOB of each unit and moves no data
   * - ``pf``
     - 1
     - Power-fail PROGRAM, which uses its own slot
   * - ``tag``
     - 4
     - Operation tag, returned in the response and read units
   * - ``count``
     - 4
     - Units in the operation: 1 to 4 for READ, 4 × planes in the mask for
       PROGRAM, 0 for ERASE and STATUS
   * - ``first``
     - ``die_unit_t``
     - First unit (unused when ``count`` is 0)

A unit (``die_unit_t``) carries ``plane``, ``unit`` (position 0 to 3 within the
plane page), ``addr`` (the DRAM address of its 4 KiB) and, for PROGRAM, the
16-byte ``oob``. The units of a PROGRAM come in order plane 0 units 0 to 3, then
plane 1 units 0 to 3. The units of a READ are distinct units of one plane page in
increasing unit order.

An operation of ``count`` N sends its first unit in the header and the other N−1
on the unit channel. The unit beats of one operation are contiguous, and
operations send their unit beats in the order of their headers. You must accept
a header without waiting for the unit beats of an earlier operation, so a READ
header is never stuck behind a program's units.

The response (``die_rsp_t``) carries the tag and a status: 0 OK, 1
UNCORRECTABLE, 2 PROGRAM_FAIL, 3 ERASE_FAIL. A READ returns one read-unit beat
(``die_runit_t``: tag, plane, unit, status OK or UNCORRECTABLE, and the unit's
OOB) per unit, in the order of its units, before its response beat. The READ
response is UNCORRECTABLE when any of its units is. A PROGRAM returns OK or
PROGRAM_FAIL, an ERASE OK or ERASE_FAIL, and ERASE_FAIL means every block in the
plane mask has failed. STATUS returns OK. The block does not issue STATUS in
this release.

Tags are per channel. A tag is in use from its header handshake until its
response handshake, and the block never reuses a tag that is in use. With four
dies and three slots each, at most 12 tags of a channel are in use.
``die_rsp_ready_o`` and ``die_runit_ready_o`` can be low, and you must hold the
beat.

The block takes read-unit beats from one channel at a time. Channels that offer
a read unit take turns, one beat each, so ``die_runit_ready_o`` of a channel
can stay low for several cycles while other channels give theirs. It is high
whenever the channel offers no read unit. A response waits while its channel
offers a read unit.

Host and GC operations on a die
-------------------------------

Garbage collection uses the same operations as the host and metadata traffic.
On the port you can tell a GC read only by its DMA address, which points into
the GC buffers of the scratch region. A GC read with ``oob_only`` = 1 returns
just the OOB, which GC needs when it rebuilds the OOB of a lost unit. GC
programs come from the partition's GC stream, and their data units carry OOB
kind GC. GC erases and metadata erases share the die's program and erase
order.

Each die keeps host reads and GC reads apart until its read slot frees. The
block then picks in this order:

1. the retry of the read that holds the slot, whatever its source;
2. the oldest waiting host read;
3. the oldest waiting GC read.

On a channel, READ headers of host reads go before READ headers of GC reads,
and both go before PROGRAM and ERASE headers. A GC read that already holds a
die's read slot is not preempted, so a host read of that die waits for it and
its retries. The host read latency target therefore assumes a free read slot.
A GC unit waits one cycle after it arrives so that the units of one plane
page, sent back to back, leave as one READ. At most two GC plane pages wait
per die.

A unit joins a waiting group of its own kind (host and member reads, or GC
reads) on the same block, page, plane and ``oob_only`` that lacks its unit
position. It never joins the group that is the die's next READ, because that
group can leave in the same cycle, so a unit that arrives while its page is
next in line starts a group of its own. Merging is otherwise free, and you must
not rely on two units leaving as one READ except for the GC case above.

Each channel writes one waiting unit per cycle. When a host or member unit and
a GC unit of one channel are staged in the same cycle, the GC unit stays in
its stage for as long as host or member units of that channel are staged, and
``gc_rd_req_ready_o`` is low for every GC read of that channel meanwhile. A GC read whose die has room therefore waits at most
one cycle for every host or member unit that its channel takes. That number is
bounded, because the channel holds at most 64 waiting host units (four dies
with four plane pages each) and frees room only when a READ is picked, which
happens at most once per die and READ time.

Every unit taken at a read port is staged for one cycle before it joins or
opens a group. The scheduler builds a READ header in the cycle it picks the
READ. A host read that reaches an idle die is picked two cycles after its
handshake, so its header is valid three cycles after the handshake when the
request channel is free. Any other READ (the next group after a READ
completes, a retry, or a GC group after its hold) first fetches its first
unit's address, which takes three more cycles. GC READs of the channel wait
while a host unit is staged or a host READ fetches its address. Programs and
erases wait while any read unit is staged or any die with a free read slot has
a READ waiting.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Queue, per die
     - Depth
     - Full when
   * - Host and member read groups
     - 4 plane pages
     - ``rd_req_ready_o`` and ``par_rd_req_ready_o`` are low for the die
   * - GC read groups
     - 2 plane pages
     - ``gc_rd_req_ready_o`` is low for the die
   * - Data programs and erases
     - 4 operations
     - The program or erase waits in its input register
   * - Metadata programs and erases
     - 2 operations
     - The program or erase waits in its input register

A program and an erase each enter through an input register of their own, which
takes a new request in every cycle in which it is empty or its request enters
its queue. A request for a full queue waits there, and ``prog_ready_o`` (or
``erase_ready_o``) stays low meanwhile, whatever die the next request is for.
Metadata erases and GC erases are taken one at a time and alternate when both
are waiting. On a die, the operations of one queue execute in the order they
were taken, a program before an erase taken in the same cycle.
The queues of all dies take one program or erase per cycle between them. When
both input registers hold a request with room, the older one enters first and
the other enters in the next cycle, the program first when both were taken in
the same cycle. A metadata operation that waits in its input register while
its die's metadata queue is empty holds back the die's data operations, so a
metadata operation taken before the die's previous operation completes always
reaches the die ahead of the queued data operations.

Channel controller contract
---------------------------

The channel controllers are outside the block (testbench models). The block
relies on this behavior, and your controller model must provide it.

* Each die has three slots: one PROGRAM, ERASE or STATUS, one READ, and one
  power-fail PROGRAM (``pf`` = 1). A slot is occupied from the header handshake
  until the response handshake. The block never sends an operation of a kind
  whose slot is occupied, and it sends ``pf`` programs only after
  ``pwr_fail_i``.
* ``die_req_ready_i`` may be low at any time.
* A READ returns its response only after the controller has taken every unit
  beat of the READ. The block reads the addresses of those units from a RAM
  that it reuses once the response is in.
* A die executes its operations one at a time, in the order it accepted them,
  except that a waiting power-fail program goes next, after the operation in
  progress.
* A PROGRAM moves each unit's 4 KiB from its DRAM address to flash and stores
  the unit's OOB. The block programs the pages of a block in increasing page
  order, and a program out of that order is a test failure.
* A READ moves each unit's 4 KiB from flash to its DRAM address, unless
  ``oob_only`` is set, and returns the OOB. An erased page reads as OK with an
  all-zero OOB (kind BLANK) and all-ones data.
* The controller can be told to fail a program or erase and to make a unit
  uncorrectable up to a given retry level.
* A cut (a power cut or a reset of the block) tears the operation in progress.
  A torn program leaves its page uncorrectable at every retry level, data and
  OOB. A torn erase leaves the block uncorrectable and unprogrammable until it is
  erased again. Operations that had not started are dropped and leave the flash
  unchanged.


Reconstruction
==============

A unit that stays uncorrectable after the read at level RETRY_MAX is rebuilt
from the rest of its row. The row is the page of the unit's superblock on every
good member, and the rebuilt data is the XOR of the units at the same unit
position on every other good member, parity member included. The OOB is rebuilt
the same way. Parity covers the data units of a row, so a pad unit (OOB kind
PAD) counts as zeros in a rebuild, data and OOB. Host READs (and GC source reads) do not see the failed read. The
parity unit reads the other members, rebuilds the unit, writes it to the DRAM
address of the original read and then completes the read.

An accumulator keeps its row from the first parity source merged into it,
through the row's close, until the first source of another row is merged into
it. While it keeps the row, the accumulator takes the place of the parity
member: the rebuilt unit is the XOR of the accumulator's unit position and the
units at that position of every other member whose sources were merged into
it. This covers a row that is still open and a closed row whose parity page
may not be on flash yet.

Sequence
--------

A rebuild goes through these steps.

1. The parity unit fetches the member mask of the unit's superblock from the
   bad-block table. Members outside the CHANNELS, DIES_PER_CH and PLANES
   geometry are dropped from the mask.
2. It looks the unit's row up among the accumulators. When an accumulator keeps
   the row, it copies the accumulator's unit position and its OOB sum into the
   4 KiB buffer and takes the members merged so far as the row's members in
   place of the mask. The copy starts at a source boundary, and no source merges and no row
   close starts while it runs.
3. It issues one die READ (``src`` RdSrcPar) for each good member other than the
   failed one, in member order, at the failed unit's block, page and unit
   position. Each READ moves its unit into one of the eight 4 KiB
   reconstruction buffers in scratch, so at most eight member reads are in
   flight.
4. Each member that lands is read over ``m_axi_par`` (ID 2, one 128-beat burst)
   and XORed into the buffer inside the block, and its reconstruction
   buffer is then free for the next member. A pad unit is not read, and its
   buffer is free as soon as it lands.
5. When every member has been merged, the buffer is written over ``m_axi_par``
   (ID 3) to the original DMA address, in one burst or in two when the address
   is not 4 KiB aligned.
6. The original read completes after the write responses, with OK status and
   the rebuilt OOB.

The member reads appear on the die-operation ports as ordinary READs at retry
level 0, and they retry like any READ. The die scheduler can merge a member
read with other reads of the same plane page that wait at the same time, as it
does for host reads, so a member read can be one unit of a multi-unit READ. The rebuilt OOB has the
data unit's fields. Its kind is GC when the stream in ``aux`` is a GC stream
and HOST otherwise.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Seen at the ports, per rebuild
     - Count
   * - Units read by die READs into the reconstruction buffers, one per member
     - good members − 1, or merged members − 1 from an accumulator
   * - ``m_axi_par`` read bursts of 128 beats (ID 2)
     - the same as units read, less the pad units among them
   * - ``m_axi_par`` write bursts (ID 3)
     - 1, or 2 for an address that is not 4 KiB aligned. None for a rebuild
       that fails.

Concurrency
-----------

One rebuild runs at a time. Up to 64 failed units wait in arrival order behind
it, and each starts when the one ahead has completed. The command unit has 64
read slots, so every host read unit in flight fits. A failed unit that arrives
while 64 are waiting is not rebuilt and completes with its error flag set,
because holding it would stall the read completions that the running rebuild
waits for. Member reads go to the die scheduler ahead of host reads, which
wait while a member read is offered.

A rebuilt unit's write and a row close never overlap on ``m_axi_par``. Rows
that close while a rebuild runs keep accumulating. The rebuild of a closed row
reads flash only, so a program into the same superblock can run at the same
time, and the order between them is free.

The copy of an accumulator takes 128 cycles, plus the cycles that the close
readout takes from it, after the parity source in flight has finished merging. Meanwhile every parity source waits, so program
completions are delayed by that much, and a row close that has not started
waits too. Sources that merge into the open row after the copy are not part of
the rebuild. A program into the row can run beside the rebuild. When it
executes after the member read of its page, that page reads erased and the
rebuild fails.

Rebuilds that fail
------------------

The read completes with its error flag set, so a host READ ends in
MEDIA_ERROR, when any of the following holds.

* Another member's unit at the same position is uncorrectable after every
  retry level.
* A member unit reads as erased (OOB kind BLANK). This is the case for a row
  that is still open, whose parity page has not been programmed.
* The unit read from the parity member (the last good member in stripe order)
  is not a PARITY unit, or a unit read from another member is. This is the
  case when the member mask changed after the row was written.
* The failed unit's own member is not in the mask, or the row has fewer than
  two good members.
* In a row rebuilt from an accumulator, the failed unit's own sources were not
  merged into it, or a merged member's page has not been programmed yet (it
  reads as erased).

Member reads that were issued all complete before the failed rebuild does, and
the write to the DMA address is skipped. A GC source read that ends with the
error flag is committed as LOST (Recovery rule 5).

A reconstruction in the row of a failed program ends in MEDIA_ERROR for as long
as the RETIRING superblock stays uncollected. The failed program leaves its page
uncorrectable at every retry level, and the row's parity page is then either
torn or never programmed, so one of the first two checks above applies. The
row of a program that the die scheduler cancelled after such a failure (see
`Program failures`_) fails in the same way, because the cancelled page reads
as erased.

A row is rebuilt from flash once its accumulator has taken another row. When
the row's last program, which carries the parity page, has not executed by
then, the rebuild ends in MEDIA_ERROR. In the row of a failed program the
failed member's page is uncorrectable, so a rebuild from the accumulator fails
as well. The member mask is read when the rebuild starts. A block retired after a failed program stays in the
mask until its superblock is erased. A member that is marked bad after its row
was written, by a BBT_ENTRY write or by a mount after a cut, is caught only when
it held the parity page.

Reset
-----

A reset drops the running rebuild and every waiting failed unit without a
completion. Their commands are dropped with the rest of the block's state.


Program failures
================

A PROGRAM that returns PROGRAM_FAIL fails every block in its plane mask. Each
such block is retired and never programmed or erased again. The allocator
handles a failed program in this order.

1. It marks the failed blocks for retirement in the bad-block table, in one
   write for the die program. From then on they are never erased, and they take
   no program once their superblock has left the stream (see below).
2. It appends one SB_BAD record per failed block (see `Journal record`_),
   plane 0 first.
3. A data stream abandons the superblock and opens its next one. Once every
   unit programmed into the abandoned superblock has had its map update
   appended, the superblock becomes RETIRING. The metadata stream usually
   stays in its superblock (see `Metadata program failures`_).
4. The units of the failed program are placed again, from their sources, at
   the stream's next location. Their map updates and the completion of their
   WRITE follow the new program. A failed program with GC units commits them by
   compare-and-swap from the new location in the same way.

Other failed programs of the same superblock, already issued on other dies,
are handled one after the other in the same way.

A program in the last row can fail after the stream has already left the
superblock and queued its close as CLOSED. The superblock still becomes
RETIRING, and the change always travels in an SB_CLOSE record with map_idx bit
15 set:

* While the CLOSED close still waits for its updates, it is turned into a
  RETIRING close, and its one record carries bit 15.
* Once the CLOSED record has been appended, a second SB_CLOSE record follows
  with bit 15 set and the capacity, partition, stream and close sequence of
  the first. Only the state changes in the table.
* A superblock that is already RETIRING gets no further record or table write
  for a later failure.

Units placed again go ahead of new host and GC units. A host stream that has
lost its superblock may have to wait for its next one at GC_RESERVE, and only
GC can free that space. While the stream of the first unit to be placed again
is a host stream without a superblock, new GC units of either partition are
therefore placed ahead of it. New host units, and units of failed GC programs
queued behind it, still wait. A GC unit that passes a host unit of the same
logical unit commits by compare-and-swap (see `Ordering rules`_), so the host
write always wins.

The die scheduler sends no further program to a failed block. When a PROGRAM
returns PROGRAM_FAIL, every program that the scheduler holds for the same die
and block, with a plane in common with the failed one, leaves its queue
unsent and completes with status ``ProgCancelled`` (code 1, which a die never
returns for a program). A program of that die and block taken later is
cancelled in the same way. For a block in the metadata range this holds until
the next program failure of that die in another metadata block, and a second
failure in the same block adds its planes. For a data block it holds while the
failure is one of the last two program failures of its die in data blocks.
The allocator treats a cancelled program like step 4 alone: its data units are
placed again from their sources, and no block
is marked or retired for it, because its block is already retiring. If the
stream places such a unit on the failed block again before it has abandoned the
superblock, the unit is cancelled and placed once more, so every unit reaches
flash once and every failed block is retired once. Programs of other blocks of
the die, and programs of the superblock on other dies, run as usual. A
cancelled program is not counted in STAT_PROG_FAIL.

The block rewrites only the units of the failed program. Units of the same row
on other members are on flash and readable, and the earlier pages of the failed
block (on TLC, the other pages of its word lines) belong to rows whose parity
page is on another member. GC chooses a RETIRING superblock ahead of every other
victim and reads each valid unit of it. A unit that then reads uncorrectable,
for example a page that the failure disturbed, is rebuilt from its row before it
is moved (see `Reconstruction`_). The row of the failed program has no parity
page, so a unit of that row that reads uncorrectable cannot be rebuilt and
keeps its victim from being erased (see `Lost units`_).

Retirement in the bad-block table
---------------------------------

A block marked for retirement keeps its place in the rows that were written
with it until its superblock is erased, because a reconstruction in those rows
needs every member that they were written with. The table therefore answers
with one of two masks.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Reader
     - Members marked for retirement
   * - Reconstruction (parity unit)
     - Included
   * - Superblock window, GC (erase and lost units), format, metadata log,
       checkpoint of the bad-block table, allocator
     - Left out

GC and the metadata log therefore never erase a retired block, and GC sets the
superblock FREE with the smaller mask, or BAD when fewer than MIN_MEMBERS good
members are left (see `Erase gate and erase`_). The retirement turns into a bad
mark when the allocator next opens the superblock. From then on every reader
sees the member as bad. You see a retirement in the superblock window from the
failure on, and in STAT_PROG_FAIL.

The checkpoint of the bad-block table shows a member marked for retirement as
bad. Mount will treat a member that the checkpoint shows bad, or that an SB_BAD
record names, as bad. After a cut the RETIRING superblock has therefore lost
the failed member from its reconstruction mask (see `Rebuilds that fail`_).

Metadata program failures
-------------------------

A failed metadata program marks its blocks for retirement at once, and the
metadata stream goes on in the same superblock without them. The superblock
shrinks as a data superblock does after an erase failure.

1. The allocator marks the failed blocks in the bad-block table and hands the
   failed program to the open sequencer, which appends one SB_BAD record per
   failed block, plane 0 first, when the journal has room. Until then the
   sequencer opens metadata superblocks only. The metadata stream never waits
   for the record, because only its own programs free journal space.
2. The journal and checkpoint units of the failed program are placed again at
   the stream's next location.
3. From its next die program on, the stream leaves the failed members out of
   the row in progress and of every later row. A row then holds fewer units,
   and its parity page moves to the last good die of the row when the failed
   die was that die.
4. Programs to a failed block that were issued before the stream took the
   failure are cancelled by the die scheduler (see `Program failures`_), and
   their units are placed again. Two more cases send a program to the failed
   block after the stream took the failure, and it is cancelled in the same
   way: the die program that the stream was filling for the failed die at that
   moment, and the rest of a row in which only failed members are left ahead
   of the stream. The next row leaves the failed members out.

The stream leaves the superblock only when fewer than max(MIN_MEMBERS, 2)
good members would be left. It then abandons it like a data stream and goes on
in its next superblock. A format accepts only a range in which the first failed
die of each metadata superblock leaves enough members (see `Metadata range for
a format`_), so this happens only after a second failure in the same
superblock or with factory bad members. A metadata superblock stays out of the superblock
table in either case. The metadata log later erases the superblock without the
retired blocks, and the metadata stream skips it when it has too few good
members.

The retirement is durable once its SB_BAD record is on flash, which is usually
well before the checkpoint next copies the bad-block table. A mount applies
the record to the bad-block table like any SB_BAD record.

While the SB_BAD record of a metadata block waits for journal space, the open
sequencer opens metadata superblocks only. Closes and data opens wait, because
each of them journals a record through the same port, and none of them could
append it before the SB_BAD record while the journal is full. Letting them go
first would put the retirement behind their records.

The parity page of a row is written with the last die program of the row, and a
program failure returns one program time after the program was sent, so the
parity page of the failed row, and of later rows sent before the stream took
the failure, usually covers units of failed or cancelled programs. These units
are placed again elsewhere, and the parity page is not rewritten. No metadata
unit is ever rebuilt from parity, so a mount and GC never read such a page.


Physical addresses and the map
==============================

A PPA is 30 bits with the fields of ``ppa_t``. The superblock of a PPA is its
block index.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Meaning
   * - 29:19
     - block
     - Block within the plane, also the superblock index
   * - 18:8
     - page
     - Page within the block
   * - 7:5
     - ch
     - Channel
   * - 4:3
     - die
     - Die within the channel
   * - 2
     - plane
     - Plane
   * - 1:0
     - unit
     - 4 KiB unit within the 16 KiB plane page

A map entry is 32 bits (``map_entry_t``). Bit 31 is valid, bit 30 is lost and
bits 29:0 are the PPA. Zero means unmapped. A lost entry (``{valid 0, lost 1,
PPA 0}``) marks a unit whose data could not be rebuilt. It points into no
superblock and carries no count, so the map entries that point into a
superblock are its valid entries only. A READ of a lost unit completes with
MEDIA_ERROR. A WRITE replaces the entry normally, and a TRIM unmaps it with a
TRIM record whose old location is invalid.

The member index of a PPA is {ch, die, plane}, 6 bits. A member exists when its
channel, die and plane are below CHANNELS, DIES_PER_CH and PLANES. Stripe order
within a row walks die programs channel first (ch0 die0, ch1 die0, and so on up
to the last channel, then die1), and within a die program plane 0 before plane
1. The parity member of a row is the last good member in stripe order. A row
of a superblock with M good members holds 4 × (M − 1) data units.

DRAM layout
-----------

.. list-table::
   :header-rows: 1
   :widths: 24 36 40

   * - Region
     - Address
     - Content
   * - Map
     - ``MAP_BASE + 4 × i``
     - Entry of map index i. LBA x of partition p has map index
       ``PART_MAP_BASE[p] + x``.
   * - Valid bitmap
     - ``BITMAP_BASE + 4 × (v >> 5)``, bit ``v[4:0]``
     - Bit of PPA value v, set while the unit holds valid data. A superblock's
       bits are contiguous and a row is eight 32-bit words at full geometry.
   * - Scratch + 0x00_0000
     - 64 × 16 KiB
     - Parity plane page of each program slot. Pad units read from here.
   * - Scratch + 0x10_0000
     - 4 × 4 KiB
     - Journal ring of four journal units, used in turn, with records in
       sequence order from the start of each unit
   * - Scratch + 0x11_0000
     - 4 × 4 KiB
     - Checkpoint copies. Copy i holds one item from the start of its copy
       until the program of that item has returned, and is programmed from
       here.
   * - Scratch + 0x20_0000
     - 64 × 16 KiB
     - GC unit buffers
   * - Scratch + 0x30_0000
     - 8 × 4 KiB
     - Reconstruction buffers
   * - Scratch + 0x40_0000
     - 0x9C0_0000 + 2^W × 8 bytes
     - Recovery directory and mount buffers (see `Recovery directory`_)

The scratch region is 0xA00_0000 bytes (160 MiB) plus the journal slots of the
recovery directory, whose size depends on the metadata range. The map region needs 4 bytes per map index that a
partition uses, and the bitmap region 64 KiB per superblock at full geometry
(``2^19`` bits). The block assumes nothing about DRAM contents after a reset.

Out-of-band field
-----------------

Every programmed unit carries a 16-byte OOB (``oob_t``), bits 127:0 of the
little-endian image.

.. list-table::
   :header-rows: 1
   :widths: 14 14 72

   * - Bits
     - Field
     - Meaning
   * - 127:124
     - kind
     - 0 BLANK, 1 HOST, 2 GC, 3 PARITY, 4 PAD, 5 JOURNAL, 6 CKPT_MAP,
       7 CKPT_BITMAP, 8 CKPT_SBT, 9 CKPT_PART, 10 CKPT_BBT
   * - 123:116
     - epoch
     - Mount epoch bits 7:0 of a metadata unit, 0 for data units
   * - 115:96
     - index
     - Item index of a checkpoint unit, ring unit (0 to 3) of a journal unit,
       0 otherwise
   * - 95:48
     - seq
     - 48-bit write sequence over data, pad and metadata units, increasing
       in the order the units are placed into die programs
   * - 47:32
     - aux
     - Data units: bit 3 partition, bits 2:0 stream. Metadata units: bits
       15:8 hold mount epoch bits 15:8
   * - 31:0
     - word
     - Data units: map index. Journal units: sequence of the first record.
       Checkpoint units: the item's journal sequence J.

A parity unit's OOB is the XOR of the OOBs of the row's data units at the same
unit position, with kind forced to PARITY. A relocated unit keeps its original map
index and gets kind GC.

Metadata units are written by the metadata stream into the metadata superblock
range as a circular log. Each is one 4 KiB unit whose OOB kind gives its type.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Kind
     - Content of the 4 KiB unit
   * - JOURNAL
     - 256 journal records in sequence order, padded with PAD records
   * - CKPT_MAP
     - Map segment ``index``: the 1,024 map entries from map index
       1,024 × ``index``, as they are in DRAM
   * - CKPT_BITMAP
     - Bitmap segment ``index`` = 16 × superblock + k: the bitmap words from
       ``BITMAP_BASE + 64 KiB × superblock + 4 KiB × k``, at most 1,024 of them
       and no more than the superblock has (8 × PAGES words in all)
   * - CKPT_SBT
     - Superblock table segment ``index``: the entries of superblocks
       256 × ``index`` onward, 16 bytes each (see below)
   * - CKPT_PART
     - Partition state: bits 30:0 PART_WPTR[0], bits 61:31 PART_WPTR[1]
   * - CKPT_BBT
     - Bad-block table segment ``index``: the member masks of blocks
       512 × ``index`` onward, 8 bytes each, bit m set when member m is good

The ``word`` of a checkpoint unit is its label J, and the unit holds every
update whose record is below J. Bytes past the item's size are not defined. A
superblock table entry holds, from bit 111 down: the RETIRING mark (1 bit),
count (20), capacity (20), erase count (16), state (3), partition (1), owner
stream (3) and close sequence (48). The layouts above and the record layout
below are what mount will read.

Journal record
--------------

Journal records are 16 bytes (``jrec_t``), 256 to a 4 KiB journal unit.

.. list-table::
   :header-rows: 1
   :widths: 14 14 72

   * - Bits
     - Field
     - Meaning
   * - 127:124
     - typ
     - 0 PAD, 1 HOST, 2 RELOC, 3 TRIM, 4 LOST, 5 SB_OPEN, 6 SB_CLOSE, 7 SB_ERASE,
       8 SB_BAD, 9 EPOCH
   * - 123:92
     - seq
     - Journal sequence, one per record
   * - 91:62
     - map_idx
     - Map index, or superblock event data
   * - 61:31
     - old_loc
     - Bit 61 valid, bits 60:31 old PPA
   * - 30:0
     - new_loc
     - Bit 30 valid, bits 29:0 new PPA

A HOST record holds the map index, the entry it replaced (invalid when the unit
was unmapped) and the new PPA. A TRIM record is written for each unit that was
mapped, with the old PPA and an invalid new location, and an unmapped unit gets
no record. RELOC records the relocation's old and new PPA. LOST records the
entry that was replaced in old_loc and an invalid new location. For SB_OPEN
and SB_CLOSE, map_idx bits 10:0 are the superblock, bits 13:11 the stream and
bit 14 the partition. An SB_CLOSE record has map_idx bit 15 set when the
superblock was closed RETIRING, and it carries the close sequence of the
superblock (the 48-bit write sequence) with bits 29:0 in the PPA field of
new_loc and bits 47:30 in the low bits of the PPA field of old_loc. Both valid
bits are clear. For SB_ERASE,
new_loc bits 15:0 carry the new erase count, and for SB_BAD, new_loc holds a PPA
of the bad block. An SB_BAD record of a failed program has map_idx bit 15 set,
the superblock, stream and partition in bits 14:0 as for SB_OPEN, and in
new_loc the PPA of the failed page (unit 0). An SB_BAD record of a failed erase
has bit 15 clear and page 0. A journal unit that is closed early (by a FLUSH,
after PAD_TIMEOUT cycles or for a checkpoint copy) is filled with PAD records,
which are all zero and take no sequence number. While the metadata log is short
of space only the checkpoint closes a journal unit early (see `Metadata log`_).


Ordering rules
==============

This section states the outcome wherever two requests meet on one address or
resource. Where the outcome depends on timing, the set of allowed outcomes is
given. The rules for map updates, relocation and the journal are justified by
the model-checked protocols described in the Protocol models document.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Requests that meet
     - Outcome
   * - WRITE or TRIM against an earlier WRITE or TRIM of the same partition with
       an intersecting range
     - The later command waits until the earlier one has completed, so its
       updates land after every update of the earlier one. Ranges of different
       partitions never meet.
   * - READ against an in-flight WRITE of an intersecting range
     - Each unit independently returns the old or the new data.
   * - READ against an in-flight TRIM
     - Each unit independently returns the old data or zeros.
   * - READ or WRITE fetched after a WRITE's or TRIM's completion was written
     - Sees the completed command's data.
   * - Commands that do not meet
     - The order of execution is free, and completions are written in the
       order the commands finish.
   * - FLUSH against earlier WRITE and TRIM
     - The FLUSH waits for all of them to complete, then for the durable pointer
       to pass the journal head sampled at that moment.
   * - FLUSH against later commands
     - Later commands are not held back and may complete before the FLUSH.
   * - GC relocation against a host WRITE or TRIM of the same unit
     - The relocation commits by compare-and-swap against the map entry it read.
       A host update that lands first makes the CAS fail, so the host always
       wins and the relocated copy stays invalid. The same holds for the LOST
       mark of a unit that could not be rebuilt.
   * - Host READ against a GC read of the same die
     - The host read goes first unless the GC read already holds the die's read
       slot. See Host and GC operations on a die.
   * - Metadata erase against a GC erase
     - They alternate. Each completion is reported only to its requester.
   * - Superblock close against outstanding map updates
     - A full superblock stays OPEN until every unit programmed into it has had
       its map update appended. It then becomes CLOSED, or RETIRING after a
       program failure, and only then can GC select it.
   * - Journal records
     - Records get consecutive sequences in the order of their map operations
       on any one map entry. JRNL_DURABLE advances only over a run of journal
       units that have all been programmed, even when later units finish
       earlier on other dies.
   * - Program failure against the close of its superblock
     - The superblock ends RETIRING. Each state it takes in the table, CLOSED
       included, comes with an SB_CLOSE record, in record order (see
       `Program failures`_).
   * - Superblock event against a copy of the superblock table
     - A copy of a superblock table segment labelled J shows every superblock
       event whose record is below J and none whose record is at or above J
       (see `Checkpoint`_). After a failed erase the superblock turns BAD in
       the table right after the SB_BAD record that leaves it fewer than
       MIN_MEMBERS good members, and the SB_BAD records of its other failed
       members follow.
   * - Erase of a superblock
     - A superblock is erased only when its count is zero, every host read in
       flight when it reached zero has finished, every relocation and LOST
       commit issued from it has ended, no program into it is outstanding, and
       the durable pointer has passed the sequence at which it reached zero. See
       `Erase gate and erase`_.
   * - Programs and erases queued for one die
     - Operations on one block reach the die port in the order they were
       issued. Operations on the metadata superblocks go ahead of queued
       operations on data superblocks of the same die, and READ headers go
       ahead of both.
   * - Die tags
     - A tag is reused only after the response handshake of its operation.
   * - Command tags
     - An internal command slot is reused only after its completion entry has
       been written. CIDs are yours and are not checked for uniqueness.

The first rule uses the partition and the range [LBA, LBA + UNITS). A READ never
waits for an overlapping WRITE, and a READ never holds back a WRITE.


Reset
=====

A reset is equal to a power cut: every register returns to its reset value, all
commands in flight are lost without completion, and DRAM contents are not
trusted. While ``rst_ni`` is low no port accepts a transfer: every ready and
valid output of ``mw_top`` is low. The ready outputs rise one clock edge after
the reset is released, so an access presented in the first cycle after reset is
accepted at the second clock edge and completes normally. The block comes out of
reset disabled, so a doorbell written then gets SLVERR, and it starts nothing on
``m_axi`` or the die ports until you enable it. A reset also ends the power-fail
state described below.

Because every pending response would arrive for a tag or ID that the block no
longer holds, you must reset the channel controllers (as a cut) and the DRAM
slave's outstanding transactions together with ``mw_top``. A response that
arrives after a reset for a request issued before it is a protocol error.

An AXI4-Lite access in flight when ``rst_ni`` falls gets no response. You must
therefore reset the register manager's outstanding access together with the
block, or reset the block only while no register access is outstanding.

Power fail
----------

When the synchronized ``pwr_fail_i`` rises, the block sets STATUS.POWER_FAIL
and IRQ_STATUS.POWER_FAIL and enters a power-fail state that lasts until the
next reset, even if ``pwr_fail_i`` falls again. In this state the units behave
as follows.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Unit
     - Behavior after the warning
   * - Command front end
     - No descriptor read is issued after the warning, and no further write
       unit is handed to the allocator.
   * - Allocator
     - No unit is placed (host, metadata or pad), so the write sequence of the
       OOB stops at the value it had.
   * - Map update pipeline
     - It stops at the next unit boundary and issues no further map operation.
       An update whose record was not appended is dropped. None of them was
       acknowledged. A TRIM in progress keeps the units already done and is never
       completed.
   * - Journal
     - No record is appended, so JRNL_HEAD stops. Records already appended are
       written to the DRAM ring, and the open journal unit is filled with PAD
       records. No journal unit is handed to the metadata stream any more.
   * - Die scheduler
     - A program or erase that has not been presented on ``die_req_o`` is
       dropped without a completion, and so is every one taken later. A
       header already presented stays until its handshake. Queued reads are
       still sent.

No ERASE starts after the warning, because an erase cut by the power loss
would leave its block unusable and takes die time from the power-fail program.
GC and the metadata log wait for the completion of a dropped erase until the
reset that follows the cut. An ERASE that a controller has already taken
completes as usual. After the mount, a superblock whose erase was dropped is in
the same state as one whose erase was cut (Recovery rule 10).

* A GC victim appended no SB_ERASE record, because that record follows the OK
  of every member. It comes back with a count of zero and GC erases it again,
  every good member included (see `Close of open superblocks`_).
* A metadata superblock that the log was erasing holds no unit that any mount
  needs. The mount erases it again (see `Metadata log after a mount`_).

Note that in a range that failures have left without a reserve (see `Metadata
range for a format`_), when the dropped erase was for the metadata stream's
next superblock, the stream has no spare superblock and no
power-fail program is sent.

A warning during the hold of a mount (see `Restart in the last erased
superblock`_) finds every record on flash, because the hold appends none, so
no power-fail program is sent. The cut that follows is handled like any cut
during a hold.

Commands that need no further map update can still complete after the warning,
such as a READ or a FLUSH whose journal units finish programming. A WRITE or
TRIM completes only when all of its records were appended before the warning.

Once every appended record has its DRAM write response and the open unit is
padded, the block sends one power-fail PROGRAM (``pf`` = 1). It holds
every journal unit of the ring that has not yet retired, at most three, in
sequence order from the oldest, followed by PAD units up to the size of the
program (4 units per plane). It is placed as follows.

* The superblock is the metadata stream's spare superblock: its current one
  while nothing has been placed in it, otherwise the next one, which the stream
  opens ahead of need. A spare whose next superblock in ring order is the
  oldest one in use is not taken, because the mount after the cut would have
  no room to restart. Without a spare the program goes to the reserve of the
  metadata log (see `Metadata log`_).
* The die is the first die of that superblock in stripe order with a good
  member, the plane mask holds its good planes, and the page is 0.
* The header is sent ahead of every other header of its channel. Programs
  already at the controllers are not waited for, and the controller executes
  the power-fail program after the operation in progress.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Field
     - Journal unit
     - Pad unit
   * - ``addr``
     - Scratch + 0x10_0000 + 4096 × ring unit
     - Scratch + 0x10_0000
   * - ``oob.kind``
     - JOURNAL
     - PAD
   * - ``oob.index``
     - Ring unit, 0 to 3
     - 0
   * - ``oob.word``
     - Sequence of the unit's first record
     - 0
   * - ``oob.aux``
     - Epoch bits 15:8 in bits 15:8, 0 in bits 7:0
     - Epoch bits 15:8 in bits 15:8, 6 (metadata stream) in bits 7:0
   * - ``oob.seq``
     - The write sequence after the last placed unit, plus the unit's position
       in the program
     - As for a journal unit

When no journal unit is outstanding, no power-fail program is sent. The
power-fail program does not advance JRNL_DURABLE. A journal
unit that was already in a normal program can reach flash twice, and both
copies hold the same records. The flush waits while there is neither a spare
nor a reserve. In every range that a format accepts the log holds the reserve
whenever the journal takes records, right after a mount included, so the flush
always has a place. This holds while five or more metadata superblocks stay
usable. A range that failures have left with four or fewer has no reserve, and
the flush waits for good when the stream has no spare. Records that were not durable before the warning are then lost, while
every write that a completed FLUSH covered is already on flash. The block then
waits for the reset that follows the cut.


Garbage collection and wear
===========================

GC reclaims the superblocks of a partition whose data has mostly been
overwritten. It chooses a victim, copies the victim's valid units into the
partition's GC stream, erases the victim once nothing can still reach it and
returns it to the partition's free pool. GC moves data only through the die
ports and the map cache, so it never uses ``m_axi`` itself. You see its work in
PART_FREE and in the superblock window, where a superblock under collection
reads as VICTIM with its capacity, owner and close sequence unchanged.

GC of a partition runs while the block is enabled, STATUS.READY is set and the
partition's free count (PART_FREE) is at or below GC_START. It also runs during a
mount, whatever the free count, while a RETIRING superblock that the mount closed
still holds valid units (see `Close of open superblocks`_). A victim, once
chosen, is collected completely, even when the free count rises above GC_START
meanwhile. Up to four victims, shared by both partitions, are in collection at
once. Only one victim of a partition is in its bitmap pass at a time, and the
partition chooses its next victim as soon as that pass has finished, so one
partition can hold all four victims while earlier ones wait at the erase gate.
When a selection chooses no victim, the partition tries again 1,024 cycles
later. GC chooses no new victim after ``pwr_fail_i``.

GC chooses no victim while the block is disabled. Work on victims already in
collection waits while the block is disabled and carries on when it is enabled
again without a format or mount, because the map, the superblock table and the
journal are kept. A policy written meanwhile applies from the next selection.

Every collection must gain space. A policy victim must free at least a minimum
number of units, the GC stream keeps its programs full while copies are still
coming, and GC takes a victim only when its copies fit in the space that GC
may use. An idle partition therefore stops collecting once its superblocks are
compact, and GC never needs more room than the free pool holds.

Geometry figures
----------------

The rules below use these figures, which follow from the geometry registers.
With 2 channels, 2 dies, 2 planes and 64 TLC pages they are 8 members, 1,792
units and 32 units.

.. code-block:: text

   members   = CHANNELS * DIES_PER_CH * PLANES
   pages     = PAGES_PSLC if CELL_MODE = PSLC, else PAGES_TLC
   SB_UNITS  = (members - 1) * pages * 4      capacity of a superblock with every member good
   MIN_GAIN  = members * 4                    one row of data units plus one plane page

A superblock's own capacity is ``(good members - 1) * pages * 4`` at the time
it was opened, and its invalid count (its gain) is capacity minus count.

Victim selection
----------------

Each selection chooses at most one victim, in this order:

1. a RETIRING superblock of the partition, the lowest index among them;
2. a SET_ASIDE superblock of the partition whose count is zero, the lowest
   index among them (see `Lost units`_);
3. the superblock nominated by wear leveling, unless the partition's previous
   victim was also a nominated one and the policy finds a victim (see `Wear
   leveling`_);
4. the choice of the partition's GC_POLICY among its CLOSED superblocks whose
   gain is at least MIN_GAIN.

A superblock stays OPEN until every unit programmed into it has had its map
update appended, so a victim never has a program outstanding. GC reads
GC_POLICY at the start of each selection, so you can change it at run time.

A superblock whose gain is below MIN_GAIN is never a policy victim, because
copying it would gain less than the GC stream can lose to padding, and a
nearly full victim holds the host units for as long as it is copied (see
Pacing_). RETIRING, SET_ASIDE and nominated victims are chosen whatever their
gain.

**Greedy.** Each CLOSED superblock sits in bucket ``min(31, count >>
BUCKET_SHIFT)`` of its partition. It is inserted at the tail of its bucket when
it becomes CLOSED and whenever a count change moves it to a different bucket. A
count change that keeps the bucket does not move it. At the start of the
selection GC takes the head of the lowest non-empty bucket. When its gain is
at least MIN_GAIN, it is the victim. Otherwise the victim is the CLOSED
superblock of the partition with the lowest count among those whose gain is at
least MIN_GAIN, ties to the lowest index, as found by the scan pass below. A
head below the minimum (a superblock that lost members and closed nearly full,
for example) therefore never stops greedy GC.

**Cost-benefit.** A scan pass reads the table four entries a cycle, from the
partition's first superblock to the end of the table. At the start of the pass
it latches W, the allocator's 48-bit write sequence (the sequence that the next
placed unit would carry). A superblock's close_seq is the same counter sampled
in the cycle in which the superblock was set CLOSED. For each CLOSED superblock
of the partition with count c, capacity C and ``C - c >= MIN_GAIN``:

.. code-block:: text

   u8    = min(255, floor(256 * c / C))
   age   = min(2^24 - 1, W - close_seq)      (0 when close_seq >= W)
   T[0]  = 65535
   T[u]  = floor(128 * (256 - u) / u)          for u = 1 .. 255
   score = age * T[u8]

T is a 256-entry constant table of (1 − u)/2u scaled by 256. The highest score
wins and ties go to the lowest index. Every selection runs a scan pass, also
under the greedy policy, because the scan finds the RETIRING and SET_ASIDE
superblocks, the wear spread and the greedy fallback. A model predicts the
victim exactly when counts, states and erase counts do not change between the
start of the selection and the end of the pass.

A victim whose count is zero when it is chosen has nothing to copy, so GC issues
no read from it, and its ERASE reaches the die ports only after the erase gate
opens. The victim of the next selection can therefore be read before that
ERASE. You see the order of selection in the superblock window, where each
victim reads as VICTIM from its selection on.

**Room.** The superblock chosen above becomes the victim only when its copies
fit. With F the partition's free count and R the units left in the GC stream's
open superblock (0 when none is open), the room is

.. code-block:: text

   room = R + max(0, F - 1) * SB_UNITS        (F in place of F - 1 during a mount)

The chosen superblock fits when its count plus the remaining units of every
victim of the partition still in collection is at most the room. A victim's
remaining units are the count that GC read last (at its selection or at the
end of its latest pass) less the units of it that GC has handed to the GC
stream since, because those already took their place in R. A chosen superblock
with a count of zero always fits, and so does a RETIRING one during a mount,
whose copies then wait until an erase frees a superblock. When the chosen
superblock does not fit, the selection chooses no victim and is tried again
1,024 cycles later, by which time an erase may have added room.

The room leaves out the last free superblock because the GC stream opens a
superblock only while F is 2 or more. The last one is kept for the units of a
failed program, for a mount's collection and for victims whose remaining units
no longer fit in the GC stream's superblock (see Streams_), and only those may
take it. A free superblock that lost members in an erase failure holds fewer
units than SB_UNITS, so the room overstates the space by the missing members of
such superblocks.

Copying valid units
-------------------

GC reads the victim's valid bitmap through the map cache, one 32-bit word per
channel of each row, and reads every valid unit with a GC read of the die
scheduler into one of 256 GC unit buffers. Buffer b is at ``Scratch +
0x20_0000 + 4096 × b``. The units of one plane page are requested one after the
other, so the die scheduler can merge them into one READ.

A unit is relocated only when its OOB is that of a data unit (kind HOST or GC)
with a map index inside the partition, and its map entry, read through the map
cache after the die read, is still valid, not lost and points at the source
PPA. The unit then goes to the partition's GC stream with kind GC and its
original map index, and it commits by compare-and-swap against the entry that
GC read. A unit whose entry has changed is dropped without any effect.

When the pass and every relocation issued by it have ended, GC reads the
victim's count. A count of zero opens the erase gate. A count that has fallen
since the previous pass starts another pass. A count that has not fallen starts
another pass after 4,096 cycles, or as soon as the count reaches zero. Units
that the allocator could not place (NO_SPACE) are therefore tried again.

GC of a partition has units to come while a victim of the partition is in its
bitmap pass, while a unit read from such a victim has been neither handed to
the GC stream nor dropped (its die read, OOB rebuild or map check is
outstanding). During that time the GC stream's partly assembled die program
is not padded: its PAD_TIMEOUT count starts again in every such cycle. The
program is padded PAD_TIMEOUT cycles after the partition's GC last had units
to come, which happens when the collection run ends, when selections choose no
victim or when every victim's pass has ended. Once the first pad unit of the
program is placed, the program is padded to its end even when GC has units to
come again, and those units go to the next program. A selection does not count
as units to come, because a partition whose selections find no victim retries
every 1,024 cycles and would otherwise never pad the copies it already holds.
The selection that follows a pass takes far fewer cycles than a PAD_TIMEOUT,
so consecutive victims of a run still share full programs. Host streams keep
the plain PAD_TIMEOUT.

Lost units
----------

A source unit that stays uncorrectable after every retry level, or whose OOB
is not that of a data unit of the partition, has its OOB rebuilt. GC reads the
OOB alone (``oob_only``) of the same unit position in every other good member
of the row, the parity member included, and XORs them. When every one of these
reads is correctable and the rebuilt map index lies in the partition, GC
commits the unit as LOST. The map entry becomes ``{valid 0, lost 1, PPA 0}`` by
compare-and-swap against the source PPA, with the count decrement, bitmap clear
and LOST journal record of a relocation. A READ of the unit then completes with
MEDIA_ERROR until the unit is overwritten or trimmed.

A unit whose OOB cannot be rebuilt (a second uncorrectable unit in its parity
group, or a row that was not fully programmed) keeps its count and its map
entry, so its victim cannot reach a count of zero. The die scheduler first
offers every uncorrectable GC source to the reconstruction (see
Reconstruction), so a GC source is committed LOST only when its row cannot
rebuild it.

A victim is set aside when a pass ends with its count above zero and every unit
that the pass read ended in an OOB that could not be rebuilt. GC sets the
superblock SET_ASIDE (state 6 in SB_INFO_STATE), counts it in
STAT_GC_SET_ASIDE and frees its victim slot, so collection of the partition
goes on. A SET_ASIDE superblock is in no list and is never a policy or wear
victim. Its units stay readable as before, and host writes and TRIMs of them
lower its count as usual. When its count reaches zero, the next selection of
its partition chooses it ahead of every victim but a RETIRING one, and it is
erased like any victim. A victim whose pass also found units that could be
moved is not set aside but collected again, so it is set aside after the pass
that finds only the units that cannot be rebuilt.

Erase gate and erase
--------------------

A victim is erased only when all of these hold:

* its count is zero,
* every host READ that held a tag with a die read outstanding or not yet issued
  when GC saw the count at zero has released that tag,
* every relocation and LOST commit issued from it has ended,
* JRNL_DURABLE has passed the JRNL_HEAD sampled when GC saw the count at zero,
* no program into it is outstanding, which holds because it is no longer OPEN.

GC then erases every good member block (one ERASE per die, with the plane mask
of its good members). When every erase has returned OK, GC appends an SB_ERASE
record with the new erase count in new_loc bits 15:0, adds one to the erase
count and sets the superblock FREE, which puts it back on its partition's free
list. Both records carry the superblock in map_idx bits 10:0 and the partition
in bit 14. Format appends no SB_ERASE record.

When an erase returns ERASE_FAIL, GC marks each failed member block bad in the
bad-block table and appends an SB_BAD record for it, with the PPA of the block
(page 0, unit 0) in new_loc. The superblock then
becomes FREE with the smaller member mask, with an SB_ERASE record as above,
or BAD without one when fewer than MIN_MEMBERS good members remain.

Pacing
------

When a RETIRING, SET_ASIDE or policy victim is selected, its valid count V, its
invalid count I = capacity − V and its capacity C are latched. A nominated
victim latches nothing and leaves the previous values in place. The partition
keeps a debt D, which is set to zero when its free count falls to GC_START.
Each host unit placed adds V, and each GC unit placed subtracts I, with D
clamped at zero. With F the free count, host units wait at the allocator while
a victim of the partition is being copied and

.. code-block:: text

   D > floor(PACE_LIMIT * C / 1024) * (F - GC_RESERVE)      (limit 0 when F <= GC_RESERVE)

The limit is proportional to the victim's capacity, so the slack it gives is
the same number of host units at every geometry. At the default PACE_LIMIT of
4,096 each free superblock above GC_RESERVE allows four capacities of debt.

The hold is taken from a register that is loaded with the debt, limit and
wear balance of the next cycle. A host unit placed in cycle t is counted in
the debt from cycle t + 2, and the hold it causes applies from the same cycle,
so at most one more host unit of the partition is placed after the unit that
takes the debt above the limit. The hold starts together with a victim's
collection, but it sees the end of a collection one cycle late, so it can
outlast it by one cycle.

While a nominated victim of the partition has units to come, the debt is
neither raised nor lowered and does not hold host units. Wear pacing applies
instead (see `Wear leveling`_).

A host stream opens a superblock only while F is above GC_RESERVE and above 2,
so a GC stream that runs at two free superblocks can always open one. Host units
are not held by the debt while no victim of the partition is being copied, or
while the only victims being copied made no progress in their last pass (their
count did not fall), so they reach NO_SPACE (see Streams_) instead of waiting
for ever.

Write units complete with NO_SPACE, and reads carry on, while a host stream of
the partition needs a superblock that it may not open (F at or below
GC_RESERVE or 2), no victim of the partition is in collection and the partition's
latest selection chose no victim. The NO_SPACE condition starts when such a
selection ends and stops when a selection chooses a victim or the partition's
GC stops running. The same rule holds at F = 0, which the GC stream's last fit
can reach (see Streams_), so host units wait there while a victim is in
collection or waits for its erase.

Space bound
-----------

The partition's spare, its nominal data units less its capacity, must hold its
four OPEN superblocks (see `Streams`_), GC_START free superblocks and MIN_GAIN
units on every other superblock, because GC can keep GC_START superblocks free
only when every closed superblock can give up MIN_GAIN units. With N = LAST − FIRST + 1
and nominal and capacity as in `Enabling the block`_:

.. code-block:: text

   needed = (4 + GC_START) * SB_UNITS + (N - 4 - GC_START) * MIN_GAIN
   accepted when GC_START >= 2, N > 4 + GC_START and nominal - capacity >= needed

GC_START must be at least 2 because the GC stream opens a superblock only while
two are free, so GC that starts at a lower free count could never place a copy.
ENABLE with a partition outside the bound is refused with a configuration
error that names the partition. A GC_START below 2 names every enabled
partition. After ENABLE the bound is checked again with
nominal replaced by the partition's present data units, the sum of
``(good members - 1) * pages * 4`` over its superblocks that are not BAD,
whenever a superblock of the partition loses members or becomes BAD, and a loss
below the bound is reported.

At the geometry above a partition of 30 superblocks with GC_START 4 needs
15,040 spare units of its nominal 53,760, which takes OP_PCT 28 or more. The
7% spare of the requirements holds the bound at that geometry only on
partitions of 151 superblocks or more.

On a partition that takes no host writes, TRIMs or failures, every policy
victim frees at least MIN_GAIN invalid units and the GC stream pads at most one
partly assembled die program (at most PLANES × 4 − 1 units) per victim. GC
therefore collects at most ``I0 / (MIN_GAIN - PLANES * 4 + 1)`` policy victims,
where I0 is the number of invalid units in the partition's CLOSED superblocks
when the writes stopped, and then stops. Wear nominations stop once the
erase-count spread is at or below WL_THRESHOLD, and each one raises the lowest
erase count of a CLOSED superblock without raising the highest.

Wear leveling
-------------

The scan pass of every selection also finds the highest erase count among the
partition's superblocks that are not BAD and the lowest among its CLOSED
superblocks. When their difference (the erase-count spread) exceeds
WL_THRESHOLD, the CLOSED superblock with that lowest erase count (lowest index
on ties) is nominated. OPEN and FREE superblocks do not count toward the lowest
erase count, because a nomination cannot raise theirs. A nominated
superblock is chosen after any RETIRING or SET_ASIDE one and before the
policy's choice. Nominations alternate with policy victims: when the
partition's previous victim was a nominated one, the selection takes the
policy's choice, and it takes the nomination only when the policy finds no
victim. RETIRING and SET_ASIDE victims leave the alternation as it was.

Wear leveling is static: it moves the cold data of the nominated superblock
through the GC path, so the superblock is erased and returns to the free pool,
where host writes wear it. It runs only inside GC, so a partition moves cold
data only while its free count is at or below GC_START. A nominated victim
needs room like any victim.

A nominated victim is mostly valid, so its copies are paced outside the debt,
at one half of the partition's program bandwidth. While it has units to come
(its bitmap pass, and every unit it read that has not yet been handed to the
GC stream or dropped) the partition keeps a wear balance B, which starts at
zero when the victim is selected. Each host unit placed adds one and each GC unit placed
subtracts one, with B clamped at zero, and host units wait while B exceeds 64.
The host and the copies therefore take turns one unit each while both are
waiting, and the copies run at the full rate when the host is idle. Each
selection nominates at most one superblock, so a large spread is brought down
one victim at a time.

You see wear leveling in the superblock window: SB_INFO_ERASE shows every
superblock's erase count, and a nominated superblock reads as VICTIM once
chosen. It is counted in STAT_GC_VICTIM like any victim.

GC meeting the host
-------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Host WRITE or TRIM of a unit between the GC read and the map check
     - The map check sees the new entry and drops the unit.
   * - Host WRITE or TRIM of a unit between the map check and the relocation's
       compare-and-swap
     - The compare-and-swap fails, the map, counts and bitmaps stay as the host
       left them, and the relocated copy stays invalid.
   * - Host READ of a unit under relocation
     - The READ returns the data of whichever location the map held at its
       lookup. Both copies hold the same data until the victim is erased, and
       the erase waits for the READ.
   * - Host WRITE of a unit that was committed as LOST
     - The WRITE maps the unit normally. A lost entry carries no count.
   * - Host WRITE or TRIM of the last counted unit of a SET_ASIDE superblock
     - The count reaches zero, and the next selection of the partition takes the
       superblock and erases it.
   * - Erase failure of the last free superblock
     - The superblock leaves the pool as BAD, or returns with fewer members.
       When no victim is eligible, write units complete with NO_SPACE.

Statistics
----------

GC reports one-cycle events to the statistics counters: a victim chosen, a
relocation committed, a relocation ended uncommitted (compare-and-swap failed
or not placed), a victim erased and set FREE, an erase that returned
ERASE_FAIL, a unit committed as LOST and a victim set aside.


Recovery rules
==============

Checkpoint
----------

The checkpoint writes every metadata item in turn as one 4 KiB metadata unit,
so that mount needs only the journal since the oldest copy. A round takes the
items in this order: the map segments of partition 0 and then of partition 1,
the bitmap segments of the superblocks of partition 0 and then of partition 1,
the superblock table segments, the partition state and the bad-block table
segments. Segments of a disabled partition are left out. A round therefore has

.. code-block:: text

   N = sum over enabled partitions of (last map segment - first map segment + 1)
     + sum over enabled partitions of (superblocks * ceil(PAGES / 128))
     + ceil(BLOCKS / 256) + 1 + ceil(BLOCKS / 512)

items. The small test geometry (two partitions of 30 superblocks with capacity
49,996 each at OP_PCT 7, 64 pages, 64 blocks) has N = 161.

An item is taken in these steps:

1. The update pipeline is held at its next unit boundary and the block waits
   until every map, bitmap, count and journal effect of the updates in it has
   finished. The journal head is then latched as the label J (Recovery rule 2).
2. For a map or bitmap segment the pipeline is released, the segment's lines are
   cleaned in the map cache, and the segment is copied from DRAM into a
   checkpoint copy while updates go on. At the end of the copy the pipeline is
   held and drained again and the journal head is latched as the end E.
3. For a superblock table segment and the partition state the pipeline stays
   held through the copy, so the copy is exact at J and E equals J. A
   superblock table segment also holds superblock events, as described below.
   The bad-block table is copied without a hold.
4. The copy is programmed only after JRNL_DURABLE has reached E (Recovery rule
   4). Copies go to the metadata stream after the journal units that are ready
   at the same time, oldest first, and a copy whose program fails is sent again.

Four copies can wait for their programs at once, and they are used in turn.
When an item is due, the next copy is still taken and a copy waits for a
record of the open journal unit, that unit is padded and closed as on a FLUSH,
so the round never waits for a journal unit to fill. While every waiting copy
needs only records of sealed units, the open unit is not padded, so records
that no copy needs stay in it for the next copies.

Copies are offered in batches. A batch opens when the next copy in turn is
still taken or no credit is left, or when the checkpoint is stopped, and it
stays open until no copy waits. While items start without credit, a batch opens
only when the next copy in turn is still taken, no copy is in flight and every
waiting copy has its records durable, so batches settle at four copies.
Back-to-back copies share die programs of the metadata stream instead of each
being padded into a program of its own, which matters while the checkpoint runs
without credit.

A new item starts only when a copy is free and a credit is left. Each journal
unit handed to the metadata stream adds CKPT_RATE credits (saturating at 15)
and each item uses one. With CKPT_RATE at 0 the checkpoint runs only when the
metadata log is short of space. A round therefore spans about N / CKPT_RATE
journal units. A mount will read
the OOB of every unit of the metadata range, load N items and replay at most
the journal units of two rounds, 256 records each, so its time grows with the
metadata range, with N (which grows with capacity) and with N / CKPT_RATE.

A superblock event (SB_OPEN, SB_CLOSE, SB_ERASE and SB_BAD) changes the
superblock table outside the update pipeline, so a superblock table segment
orders the events against its label as well. Every event appends its record
before it writes the table. From the start of a superblock table segment item
to the end of its copy the journal takes no superblock event record, and J is
latched only once the table writes of the event records appended before the
item have landed. The copy is therefore exact at J for superblock events too.
The other items need no
such hold, because superblock events change no map, bitmap or partition state,
and the bad-block table is marked before an SB_BAD record is appended.

Three kinds of table write have no record. A copy can show each of them, and a
mount restores the table without replaying them.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Write
     - After a mount
   * - Pop from a free list by the allocator
     - The entry stays FREE until the SB_OPEN record and the write of OPEN, and
       only the list changes. The load rebuilds the free lists from the states
       of the entries.
   * - VICTIM, set by GC when it selects a superblock
     - A copy shows VICTIM with the RETIRING mark set when the superblock was
       RETIRING at the write. Every other write of the entry clears the mark.
       The load turns a VICTIM back into RETIRING or CLOSED by the mark (see
       `Loads`_), and GC selects it again. A RETIRING superblock is therefore
       still RETIRING after a cut, and a mount collects it before READY.
   * - SET_ASIDE, set by GC after a pass
     - A copy taken after the write loads SET_ASIDE. An older copy gives the
       state before the selection, or the load of VICTIM above, and GC selects
       the superblock again and sets it aside after its next pass.

While an item is taken, its hold stops the update pipeline for the drain
before J and E and, for the superblock table, for 256 table lookups. Host
writes see this as extra completion time, never as an error. Opens, closes
and erases of superblocks wait at their records while a superblock table
segment is taken.

Metadata log
------------

The metadata stream writes journal and checkpoint units into the metadata range
as a circular log. It fills one metadata superblock after another in index
order, wraps from META_SB.LAST to META_SB.FIRST and skips a superblock with
fewer good members than it needs. It opens a superblock only after the log has
erased it, and it waits while the superblock after the next one is the oldest
one still in use. The superblock just before the oldest one in use therefore
stays erased. It is the restart superblock that a mount after a cut needs (see
`Metadata log after a mount`_), and only the hold of such a mount lets the
stream write there.

The log also holds back the two usable erased superblocks farthest ahead of the
stream. The nearer one is the reserve,
which takes the power-fail program when the stream has no spare for it (see
`Power fail`_). The farther one is the room where the mount after that program
restarts the stream. The stream waits at the reserve as it waits at the oldest
superblock in use, so no journal, checkpoint or pad unit is ever placed in
either of them. Each superblock that the log erases becomes the new room and
releases the old reserve to the stream. The log holds back the reserve and the
room from the superblocks that a mount erases in the same way, so the reserve
is there whenever the journal takes records. Only the hold of a mount lets the
stream write them, nearest first, and each leaves the reserve or the room as
the stream opens it. The hold ends only once the log holds both again. The log
holds neither in a range that failures have left with fewer than five usable
superblocks (see `Metadata range for a format`_).

A metadata superblock is sealed when every unit sent before the first unit of
the next superblock has returned. It is erased and reused once N checkpoint
items started after its seal are on flash, or for a superblock that was in use
at a mount, once its count c(S) of the resumed round is on flash (see `Metadata
log after a mount`_). By then every item has a newer copy elsewhere, and every journal unit in it holds records below the label of every
newest copy, so no mount can need it. The log erases the good members of the
oldest sealed superblock through the die port and then hands it back to the
metadata stream.

Consecutive sealed superblocks with the same item count form one group, and
the log keeps the count of up to 32 groups. When all 32 wait, the next seal
joins the newest group and that group takes the later count. Its superblocks
then wait longer for their round, but no superblock is ever reused early. Only
a range of more than 33 superblocks can reach this point, and a format refuses
such a range. An erase failure marks the failed member bad in the bad-block
table, and the superblock comes back with a smaller mask or is skipped, as at
format. A metadata program failure retires its block (see `Program
failures`_), and its units are placed again like data units.

Let R be the number of usable superblocks in the metadata range, each judged
by its last erase. After a format or mount the whole range counts as usable
until every superblock has been erased once since. The checkpoint starts items
without credit once at most R / 2 (rounded down) erased superblocks are left
ahead of the one being written, held ones included, so rounds follow each
other as fast as the copies allow. The stream itself may use R − 2 superblocks
when the log holds two, and R − 1 otherwise.

The log is short of space when at most one erased superblock that the stream
may use is left ahead of the one being written (none, when the stream may use
only two), or when a group of sealed superblocks could not reach its count at
the cost of the short state. For each group the
log compares two figures. One is the die programs that the items the group
still waits for take while the log is short, 2 × ceil(n / 4) + 2 for n items.
The other is the room the group can count on: the erased superblocks that the
stream may use ahead of the one being written and the superblocks of the older
groups, which the log erases first, each counted as per_sb die programs of
`Metadata range for a format`_. While the log holds fewer superblocks than it
keeps back, as after a hold that used the reserve, the superblocks that it
erases next restore the held ones first, so the room of each group leaves out
that many superblocks of the older groups. The log checks one group a cycle from the
oldest and is short from the end of a pass in which a group falls short until
the end of a pass in which none does. While the log is short it holds the
update pipeline and the checkpoint starts items without credit, so the space
left goes to the rounds that let the log reclaim. Host commands then wait for
their updates and complete once the log has room again. Only superblocks that
the metadata stream can use count as erased. A superblock that an erase or
program failure left with fewer good members than the stream needs is never
counted.

While the log is short, and during the hold of a mount, the metadata stream
keeps a partly assembled die program open past PAD_TIMEOUT as long as the
checkpoint has another copy on its way: one in its sequencer, one that can
start, or one that waits with its records durable. The program is padded
PAD_TIMEOUT cycles after the checkpoint has none on its way. Copies therefore
share die programs, and a journal unit that a copy waits for goes out once
the checkpoint can take no further item. At other times the metadata stream
pads after PAD_TIMEOUT like any stream.

While the log is short and the checkpoint runs, the journal closes its open
unit early only when a copy waits for its records, never after PAD_TIMEOUT or
for a FLUSH. Records that do
not pass the update pipeline, such as superblock events of the allocator and
GC, then join the unit that the next batch of copies waits for, so a batch
still costs at most one journal program. A FLUSH that comes meanwhile completes
once that unit is durable.

You must choose the metadata range so that this works out. The superblocks
that the stream may use must hold the oldest superblock, the die programs of a
whole round and the superblock in which the round starts, as `Metadata range
for a format`_ states, and a format refuses a range that is smaller. A
program failure costs the failed members only, unless it leaves the superblock
with too few members (see `Metadata program failures`_). The format rules make
sure that the first failed die of each metadata superblock never does. At the small test
geometry an eight-member metadata superblock holds 1,792 units and a
two-member one 256. At full
geometry with a 2^30-unit map N is about 1.08 million, so the round spans
several metadata superblocks.

A cut costs the log the unfilled rest of the superblock being written, because
the mount restarts the stream in an erased superblock. The mount resumes the
round where it stopped, so after it each superblock in use waits for no more
items than before the cut, apart from at most three items that were in flight.
A cut while the log holds the update pipeline can leave the stream only the
superblock it restarts in and the one before the oldest in use. The mount then
holds (see `Restart in the last erased superblock`_), so a further cut costs
only the copies of that hold.

Cuts during a checkpoint
------------------------

A cut at any step of an item leaves the newest copy of that item on flash
untouched, because a copy is written only to an erased location and the log
erases nothing that a mount could need.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Cut during
     - What a mount will find
   * - The hold, the CLEAN or the copy (steps 1 to 3)
     - Nothing of the new copy. The previous copy of the item and the journal
       since its label are intact.
   * - The wait for JRNL_DURABLE or the program (step 4)
     - Either no new copy or a torn unit, which reads as uncorrectable at every
       retry level and is ignored. The previous copy is used.
   * - An erase of the metadata log
     - A torn superblock that holds no unit any mount needs. The mount erases
       it again when it reads as uncorrectable throughout, and otherwise keeps
       it as the oldest superblock in use, so the log erases it again later.

Mount will finish with STATUS.MOUNT_ERROR, IRQ_STATUS.MOUNT_DONE and
IRQ_STATUS.ERROR set and STATUS.READY low when a superblock table segment, the
partition state or a bad-block table segment has no copy in the metadata range
that reads back without an uncorrectable error. In normal operation a map or
bitmap segment without such a copy has had none since the format, which left
it zero. The mount
therefore writes zeros over it and takes it at label 0, so the replay starts
at sequence 0. This is how a cut before the first whole round keeps every
flushed write. The mount ends with the error instead when some other copy has
a label above 0 and no journal unit with first sequence 0 is found, because
the records that the segment needs are then gone. A gap in the journal is not
an error, because replay stops at the first gap. After a MOUNT_ERROR you must
format.

Rules from the plan review
--------------------------

The rules below were adopted after the second plan review. Some of them bind
the mount (see `Mount`_).

1. A superblock becomes a victim only when no program into it is outstanding.
2. The checkpoint label J is latched before the CLEAN of a map or bitmap
   segment, at a point where every record up to J has finished its map and
   bitmap operations. This part is built.
3. A data superblock's first program waits until the durable pointer has
   passed its SB_OPEN record. This part is built.
4. A checkpoint item is programmed only after the records of every update that
   had issued its map operation by the end of the copy are durable. This part
   is built.
5. A GC source unit that cannot be rebuilt is committed as LOST: the map entry
   is replaced by the lost entry by CAS, with the count, bitmap and journal
   updates of a relocation. A READ of the unit returns MEDIA_ERROR until the
   unit is overwritten or trimmed. The update pipeline and READ parts are
   built.
6. The valid units of an unfinished row are relocated during mount before host
   commands are accepted. While a row is open, a reconstruction in it uses the
   row's accumulator (see `Reconstruction`_). The reconstruction part is built.
   Mount closes a superblock with an unfinished row as RETIRING and collects it
   before READY (see `Close of open superblocks`_).

The protocol models (see the Protocol models document, Rules for the
specification) added the rules below. They bind the units named in them.

7. The records of one map index are appended in the order of their map
   operations. Records of different indexes may be appended in any order. The
   update pipeline appends in the order of its map operations, so it meets this
   rule. Requests from different sources can reach their map operations in
   another order than their handshakes.
8. The update pipeline issues a map operation only while it holds journal space
   for the record that follows. The journal grants one credit for each record
   that fits in the ring without a unit retiring, and the pipeline holds at
   most 32. A unit that leaves no record (a TRIM of an unmapped unit or a failed
   RELOC) hands its credit back. The other journal sources and early pads (FLUSH
   and PAD_TIMEOUT) never take reserved space, so a full ring stalls an update
   before its map operation and never its record. This matters once the
   checkpoint exists, because a checkpoint waits for those records and only a
   checkpoint frees journal space.
9. A superblock counts as having a program outstanding until every unit
   programmed into it has had its update appended. This part is built: the
   allocator sets a superblock CLOSED or RETIRING only after that point, so
   with rule 1 GC never selects a superblock with a program outstanding.
10. The erase record is appended after the erase has returned OK. A cut during
    the erase leaves the superblock a victim with a count of zero, and it is
    erased again.
11. FLUSH completes when the durable pointer has passed the head sampled after
    every earlier WRITE and TRIM completed, never on its own journal unit.
12. In the map cache, a tag compare sees every tag write made after its tag
    read, a write in the data stage is seen by the next operation on that way
    and by the victim data captured for write-back, a way with an operation in
    the data stage is never chosen as a victim, replays of a filled MSHR go
    ahead of a request stalled in the tag stage, and a line's MSHR stays
    allocated until its queue has drained.

Mount will read the metadata units' OOB to find the newest intact copy of each
checkpoint item, replay the journal from the oldest item's J up to the first
gap, move each SEQ_APPEND write pointer past the map index of every replayed
host record, scan the OOB of every open superblock and close it. A replayed
record applies to an item only when its sequence is at or past that item's J,
because the copy labelled J shows the item before record J. Mount
must also read page 0 of the metadata superblock after the last one in use,
where a power-fail program may sit, and accept a journal unit that it finds
twice.


Mount
=====

A mount reads the metadata range, picks the newest intact copy of every
checkpoint item, loads the items into DRAM and the on-chip tables, replays the
journal from the oldest label, and restarts the journal in a new mount epoch.
It writes nothing to flash before the journal restarts, apart from erasing
metadata superblocks that hold nothing a mount needs.

Starting a mount
----------------

You start a mount by writing CTRL with MOUNT and ENABLE both set, whether the
block is disabled or enabled. STATUS.MOUNT_BUSY is set
until the mount ends. A mount is refused while STATUS.READY is 1 (after a format
or an earlier mount since reset): it ends within a few cycles with
STATUS.MOUNT_ERROR, IRQ_STATUS.MOUNT_DONE and IRQ_STATUS.ERROR set and changes
nothing else, so READY stays 1. The block fetches no descriptor until READY
rises, and a doorbell written during the mount is kept and served then.
Disabling the block during a mount stops the mount where it is, and you must
reset the block before you mount again.

The configuration registers must hold the values that were in use when the
array was formatted (geometry, META_SB, the partition ranges, modes and map
bases). OP_PCT may differ, because the capacity is computed again at enable,
but a map segment that the new capacity adds has no copy, so the mount fails
once the journal from sequence 0 is gone (see `Cuts during a checkpoint`_).
The factory bad blocks need not be loaded again, because the bad-block table
is one of the items.

Steps
-----

1. **Wait.** The mount empties the map cache and waits until the bad-block
   table and the superblock table have finished clearing after reset.
2. **Clear.** The item slots of the recovery directory that the configuration
   uses are zeroed over m_axi.
3. **Scan.** The block reads the OOB of every unit of every member that exists
   in the geometry, for every page of every superblock from META_SB.FIRST to
   META_SB.LAST, with ``oob_only`` READs at retry level 0 and retries as for
   any read. A unit is intact when it reads without an uncorrectable error and
   its kind is JOURNAL or a checkpoint kind. Every other unit (BLANK, PAD,
   PARITY, torn or uncorrectable) is ignored. Each intact unit is entered in
   the directory as described below. Journal units go to the journal list
   first. Once the scan has ended, the journal slots are zeroed and every entry
   of the list is entered in them.
4. **Load.** The items of the current configuration are taken in round order
   (see `Checkpoint`_). A table item with no directory entry ends the mount
   with an error. A map or bitmap segment with none gets a 4 KiB burst of
   zeros at its DRAM place and counts as loaded at label 0. Each other item is
   read from its newest copy with a READ of the whole unit at its DRAM place
   (see the load table), and a READ that stays uncorrectable ends the mount
   with an error.
5. **Find the start.** The oldest label Jo is the lowest J over all loaded
   items. The journal unit that holds Jo is the one with the highest first
   sequence F in the range Jo − 255 to Jo (not below 0) that has a directory
   entry. When there is none, nothing is replayed and G is Jo, unless a
   zeroed segment makes this an error (see `Cuts during a checkpoint`_).
   Nothing is replayed either when every item was loaded from a copy of the newest
   epoch and no journal unit of that epoch exists. That epoch never moved
   JRNL_DURABLE, so every label is the G at which it restarted.
6. **Erase.** Every metadata superblock outside the part of the log still in
   use (see `Metadata log after a mount`_) is erased. A full log has So and
   the superblocks after it that nothing needs, or Sn, erased instead (see
   `Restart in the last erased superblock`_).
7. **Replay.** The replay walks the journal from the unit of step 5 and applies each
   record to the items whose label it is at or past (sequence ≥ J). It stops at
   the first gap. It then reports the end sequence G, the first sequence it did
   not replay, or Jo when the walk stopped below Jo.
8. **Restart.** JRNL_HEAD and JRNL_DURABLE are set to G, the write sequence is
   set to 1,024 above the highest write sequence found on flash (the replay's
   value or one above the newest metadata unit), because torn programs used
   sequences that no read returns, and the checkpoint round and the
   metadata stream resume as described in `Metadata log after a mount`_. The first record appended is an EPOCH record. The replay then closes
   the open superblocks and relocates the valid units of unfinished rows, with
   their records appended as in normal operation.
9. **Ready.** STATUS.READY rises and IRQ_STATUS.MOUNT_DONE is set. A restart
   next to the oldest superblock in use first holds (see `Restart in the last
   erased superblock`_).

An error in steps 1 to 7 ends the mount at once with STATUS.MOUNT_ERROR,
IRQ_STATUS.MOUNT_DONE and IRQ_STATUS.ERROR set and READY low. After it you must
format. The mount also ends with an error, before it reads flash, when the
metadata range can hold 2^23 units or more (see `Recovery directory`_).

Loads
-----

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Item
     - Where the copy goes
   * - CKPT_MAP
     - DRAM at ``MAP_BASE + 4 KiB × index``
   * - CKPT_BITMAP
     - DRAM at ``BITMAP_BASE + 64 KiB × superblock + 4 KiB × k``. Bytes past
       the superblock's 8 × PAGES words land on bitmap words of pages that do
       not exist.
   * - CKPT_SBT
     - Each 16-byte entry of a superblock below BLOCKS is written into the
       superblock table, count and erase count included. A superblock stored
       as VICTIM is loaded as RETIRING when its RETIRING mark is set and as
       CLOSED otherwise, so GC selects it again.
   * - CKPT_PART
     - PART_WPTR[0] and PART_WPTR[1]
   * - CKPT_BBT
     - Each member that exists in the geometry and has its bit clear is marked
       bad in the bad-block table

A map segment that belongs to both partitions (their map index ranges meet
inside one segment) is one item of each partition in the round. Both items have
the same copies, so they share one directory slot.

Recovery directory
------------------

The directory and the mount buffers are placed in the scratch region. Byte
offsets are from SCRATCH_BASE.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Offset
     - Size
     - Content
   * - 0x40_0000
     - 8 × 4 KiB
     - Load buffers for superblock table, partition and bad-block items
   * - 0x40_8000
     - 8 × 4 KiB
     - Journal unit buffers of the replay
   * - 0x41_0000
     - 16 × 16 B
     - Item slots of the superblock table segments (slot 0 to 7), the partition
       state (slot 8) and the bad-block table segments (slot 9 to 12)
   * - 0x48_0000
     - 32,768 × 16 B
     - Item slots of the bitmap segments, slot = segment index
   * - 0x100_0000
     - 1,048,576 × 16 B
     - Item slots of the map segments, slot = segment index
   * - 0x200_0000
     - up to 2^23 × 16 B
     - Journal list, one entry for each intact journal unit that the scan found
   * - 0xA00_0000
     - 2^W × 8 B
     - Journal slots, slot = first sequence bits W−1:0

.. list-table::
   :header-rows: 1
   :widths: 18 20 62

   * - Entry
     - Bits
     - Field
   * - Item slot
     - 31
     - Valid
   * - Item slot
     - 29:0
     - PPA of the copy
   * - Item slot
     - 63:32
     - Label J
   * - Item slot
     - 111:64
     - Write sequence of the copy
   * - Item slot
     - 127:112
     - Epoch of the copy
   * - Journal slot
     - 63
     - Valid
   * - Journal slot
     - 62:33
     - PPA of the unit
   * - Journal slot
     - 32:17
     - Epoch of the unit
   * - Journal slot
     - 16:0
     - First sequence bits 31:15
   * - List entry
     - 29:0
     - PPA of the unit
   * - List entry
     - 61:30
     - First sequence
   * - List entry
     - 77:62
     - Epoch of the unit

A copy replaces the one in its item slot when its label is later (serial
arithmetic on 32 bits) or, with an equal label, when its write sequence is
higher. A journal unit replaces the one in its slot when its first sequence is
later, or when the two first sequences are equal and its epoch is newer. A
journal unit found twice with the same epoch keeps the first one entered, and
both hold the same records.

The key width W is the number of significant bits in the span of the first
sequences that the scan found (the highest minus the lowest, in serial order),
and at least 15. Journal units with different first sequences then never
share a slot. You can bound the span from the configuration. Every journal unit
holds at most 256 records and the range holds at most R × SB_UNITS units (see
`Metadata range for a format`_), so the span is below 256 × R × SB_UNITS and W
is at most

.. code-block:: text

   W_max = max(15, 8 + ceil(log2(R * SB_UNITS)))

You must reserve 0xA00_0000 + 2^W_max × 8 bytes of scratch. At the smallest
ranges that a format accepts, the small test geometry (R = 5, SB_UNITS = 1,792,
so R × SB_UNITS = 8,960) gives W_max = 22 and 32 MiB of journal slots, and the
full geometry with R = 13 (13 × 516,096 = 6,709,248 units) gives W_max = 31
and 16 GiB, as does the largest range of 16 metadata superblocks. Sequences
must stay within 2^31 of each other to be ordered by serial arithmetic, so the
mount ends with an error at once when R × SB_UNITS is 2^23 or more. At full
geometry that allows up to 16 metadata superblocks. A format refuses such a
range (see `Metadata range for a format`_), so you meet this error only when
META_SB or the geometry was changed between the format and the mount.

The journal slots are zeroed only after the scan, because W is known only then.
Their zeroing therefore costs 2^W × 8 bytes of writes, which is 256 KiB when the
span is below 2^15, and the list costs one 16-byte write and read for each
journal unit.

Mount epochs
------------

The epoch is 16 bits. The epoch of a mount is one more (modulo 65,536) than
the epoch of the newest metadata unit found, the one with the highest write
sequence. Every metadata unit programmed after the restart carries it, bits
7:0 in ``oob.epoch`` and bits 15:8 in ``oob.aux`` bits 15:8, and format starts
at epoch 0. Epoch b is newer than epoch a when ``(b − a) mod 65536`` is between
1 and 32,767.

A unit stranded beyond a gap stays in the log until a whole checkpoint round
after some later restart is on flash, and a mount that is cut before that
point does not reclaim it. Its epoch is therefore told apart correctly only
while fewer than 32,768 mounts separate it from the newest unit, which means
32,767 cuts in a row, each before the first round after its mount is on flash.

The EPOCH record is the first record of an epoch. Its sequence is G, map_idx
bits 15:0 hold the new epoch and bits 29:16 bits 13:0 of the epoch before it,
and both locations are invalid. It changes no state when it is replayed.

In the walk, a journal unit whose epoch is older than the epoch of the unit
before it is a gap. Units that an earlier mount left beyond its gap (a unit
written after a missing one) therefore never join a later walk, because the
journal of the new epoch starts at that gap and overwrites their sequences
with newer units.

Metadata log after a mount
--------------------------

The newest superblock Sn is the one that holds the intact metadata unit with
the highest write sequence, and the oldest superblock So is the first
superblock after Sn in ring order that holds an intact unit. The superblocks
from So to Sn in ring order are in use. The first of them that holds the
loaded copy of an item or the journal unit where the replay starts is Sk. The superblocks from So up to the
one before Sk hold nothing that this or a later mount reads, for example when
the warning of a cut dropped the log's erase of So. The mount therefore takes
Sk as the oldest superblock in use, except when the log is full (see `Restart
in the last erased superblock`_), when a map or bitmap segment was zeroed, when
no start unit was found, or when every item comes from a newest epoch without
journal units. In those cases it keeps So. The rest of this section calls the
oldest superblock that the mount keeps So.

A block retired by a failed program is never erased again, so it keeps the
metadata units that it held when the log erased the rest of its superblock.
These units are older than every unit in use, but the stream skips a
superblock with too few good members, so such a superblock can also lie
between two superblocks in use. Ring order therefore decides So, and never the
age of the units. A superblock that holds nothing but such units can be So.
When such a So follows Sn, the log is full, and the
mount restarts by the counts of the copies as after a hold (see `Restart in the
last erased superblock`_). Nothing that the mount reads lies in such a So, so
its count is 0.

The mount restarts the metadata stream in the superblock after Sn, which the
log keeps erased in normal operation (see `Metadata log`_). It erases the good
members of that superblock and of every other one up to So, marks a member
whose erase fails as bad, and restarts the stream with So as the oldest
superblock in use.

The checkpoint round resumes where it stopped instead of at its first item.
Let item a be the loaded item whose copy has the highest write sequence. The
round resumes at item a − 3 in round order (wrapping from the first item to
the last), because four copies can be programmed at once and reach flash out
of order, and every item before a − 3 had its copy on flash before item a
started. An item x then comes at position p(x) = (x − (a − 3)) mod N of the
resumed round, and its copy is on flash once p(x) + 1 items of the resumed
round are.

The mount works out for each superblock S from So to Sn the number c(S) of
items of the resumed round that must be on flash before the log may erase S.
Item x needs the superblock that holds its loaded copy and every superblock
S that may hold a journal record at or above its label J. Let h(S) be the
highest first sequence of the journal units in S. S may hold such a record
when h(S) is at least J − 255, unless a later superblock in ring order has its
lowest first sequence above h(S) and at or below J, because the records of a
journal unit end before the first record of every unit written after it. A
copy of the newest epoch needs no journal superblock when that epoch has no
journal unit, and an item without a copy needs So. Then

.. code-block:: text

   c(S) = max over items x that need S or a superblock before S of p(x) + 1

and c(S) is 0 when no item needs S or one before it. The log erases the
superblocks in use in ring order, each once c(S) items of the resumed round
are on flash. Superblocks sealed after the restart wait for N items started
after their seal, as in normal operation. Until then the stream may use every
superblock that the mount erased except the reserve and the room, or except
the one before So in a range without a reserve.

From the restart until READY the checkpoint runs, and the log reclaims and
goes short of space by the rules of `Metadata log`_, as after READY. The
EPOCH record, the SB_CLOSE records of the close and the records of the
collection are therefore placed like any other records. While the log is
short, the update pipeline holds the relocations of the collection and the
journal closes its unit early only for a copy.

Restart in the last erased superblock
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The mount decides after the restart whether it holds. It waits 192 cycles,
so that the groups of the superblocks in use reach the log and the log has
checked their room, and it then holds when the log has no room. The log has
room when the erased superblocks that the stream can use from the restart
superblock up to So number at least three, or four with a reserve (the reserve
and the room among them), when it holds the reserve and the room, and when no
group is short of room (see `Metadata log`_). A superblock with too few good
members lies in the ring but is not counted. The log takes the last point only
from a check of every group that began after the last change of the erased or
held superblocks, the oldest superblock in use or the groups, which ends at
most 2n + 3 cycles after that change for n groups. The 192 cycles count as part of
the hold. During the hold the checkpoint runs and the log reclaims as in normal
operation, but no record is appended (the EPOCH record included), no open
superblock is closed and READY stays low. The stream may write every erased
superblock up to So, the one before So, the reserve and the room included, and
it receives only checkpoint copies of the new epoch, all labelled G. The hold
ends once the log has room, counted from the superblock that the stream
writes, where two erased superblocks, or three with a reserve, are then
enough. The EPOCH record, the close and READY then follow as after any mount.

The log is full when So follows Sn. A cut during a hold that restarted in the
superblock before So leaves such a log, with only checkpoint copies of the
newest epoch in Sn, so no unit of an older epoch shares Sn and no journal unit
of the newest epoch exists. The mount decides a full log by the counts of the
copies on flash, Sn included.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Count of So
     - Restart
   * - c(So) = 0
     - The log may have begun to erase So. The mount erases So and the
       following superblocks whose count is 0, one at a time in ring order,
       restarts in So and keeps the rest up to Sn in use.
   * - c(So) > 0, after a hold
     - The log has not erased So. The mount erases Sn, restarts in it and
       holds again. The items whose loaded copy lay in Sn count as items
       without a copy, and the round resumes after the newest copy outside
       Sn.
   * - c(So) > 0, and the log was not left by a hold
     - The mount ends with MOUNT_ERROR, which the log never causes.

Any number of cuts in a row therefore leaves the array mountable, provided
that a hold in Sn alone can write the copies that So waits for (see below). No
record is appended during a hold, so every mount in such a row restores the state
that the first hold started from. A mount erases only what that state no
longer needs: So and the superblocks after it whose count is 0, or Sn with
copies that the log never relied on. A whole round of a hold in Sn makes every
other superblock count 0, so the mount replays nothing (see `Steps`_) and
restarts in So with Sn as the oldest superblock in use. The mount and the log
erase one superblock at a time from the oldest, so a cut during an erase
leaves at most that one superblock torn, and the next mount finds one of the
two cases above or an erased superblock after Sn. Each cut during a hold costs
only the copies that its hold had written into Sn.

A hold in Sn alone has only Sn for the c(So) copies that free So, and a format
does not check that they fit. Where a round takes more than one metadata
superblock (programs above per_sb in `Metadata range for a format`_, as at
full geometry), a cut that leaves the log full while So still waits for more
copies than Sn holds leaves the mount a hold that cannot end.

Cuts during a mount
-------------------

Up to the restart, a mount changes flash only by erasing superblocks that hold
no intact unit, or after a hold the superblocks whose content the state at G
no longer needs. A cut therefore leaves flash as a new mount needs it. After the
restart, the units of the new epoch continue the journal at G, and a mount that
follows a cut walks into them. The copies that the first mount loaded are still
the newest ones, so a second mount loads the same items and replays the same
records and then those of the new epoch.

Replay
------

The replay starts at the journal unit that holds Jo. It reads each unit with a
die READ into one of the eight replay buffers, reads the buffer back over
``m_axi`` in 8-beat bursts and takes the records in order. A burst is issued
only when every beat of it fits in the record queue, so the replay never holds
the R channel, which it shares with the directory lookups. The first PAD
record ends the records of a unit. The next unit is the one whose first
sequence follows the last record of this one, and it is looked up in the
directory. Records below Jo are skipped.

The walk stops at G, the first sequence it does not replay, when one of these
holds:

* the directory has no journal unit with the next first sequence;
* that unit has an older epoch than the unit before it;
* the unit reads as uncorrectable, or its OOB is not a JOURNAL unit with the
  expected first sequence;
* a record inside a unit does not carry the next sequence.

The start unit can end below Jo when the log has reclaimed every unit after
it, for example when the unit lies on a retired member that kept it. A walk
that stops below Jo has replayed nothing, so it reports Jo as G and the
journal restarts at or above every label.

Each record takes effect on an item only when its sequence is at or past that
item's label J. The effects are judged one by one, because the items were
taken at different labels.

.. list-table::
   :header-rows: 1
   :widths: 22 46 32

   * - Record
     - Effect
     - Label it is compared with
   * - HOST, RELOC, TRIM, LOST
     - The map entry of map_idx gets the new location (zero for TRIM, the lost
       entry for LOST)
     - The map segment of map_idx
   * -
     - The count of the old location's superblock falls by one and that of
       the new location's superblock rises by one
     - The superblock table segment of each superblock
   * -
     - The bitmap bit of the old location is cleared and that of the new
       location is set
     - The bitmap segment of each location
   * - HOST in a SEQ_APPEND partition
     - PART_WPTR is raised to at least LBA + 1
     - The partition state
   * - SB_OPEN
     - The superblock becomes OPEN with the stream and partition of the
       record and the capacity of its present member mask
     - The superblock table segment of the superblock
   * - SB_CLOSE
     - The superblock becomes CLOSED with the same capacity, or RETIRING when
       map_idx bit 15 is set, with the close sequence of the record
     - The superblock table segment of the superblock
   * - SB_ERASE
     - The superblock becomes FREE with the erase count of the record
     - The superblock table segment of the superblock
   * - SB_BAD
     - The member is marked bad in the bad-block table
     - The bad-block table segment of the block
   * - SB_BAD of an erase failure (map_idx bit 15 clear)
     - After the member is marked, the superblock becomes BAD when fewer than
       MIN_MEMBERS of its members are good
     - The superblock table segment of the superblock
   * - EPOCH
     - None
     -

The count and bitmap effects are taken from the record's own old and new
locations, never from the map entry in DRAM, because the map segment can hold
a later state than the table segment. A superblock event for a superblock in
the metadata range is ignored.

Records take effect in sequence order. The map and bitmap operations of one
map index reach the map cache in record order, a superblock event waits until
the count effects of every earlier record have reached the table, and no later
record starts before the event is applied. The replay appends no record and
takes no journal credit.

The walk reads each journal unit once and looks up to three labels per data
record (map, old bitmap and new bitmap segment), with up to 64 lookups in
flight. With directory answers 40 to 100 cycles late and every other port
ready, it takes 5.66 cycles per record (``make unit U=jrnl_replay``, case 5).

Close of open superblocks
-------------------------

After the walk, and before the end is reported, the replay finds every OPEN
superblock outside the metadata range with a scan of the superblock table (at
most 16 of them). For each one it reads the OOB of every unit of every good
member, page by page from page 0, and stops at the first page where every unit
reads as erased. A row is unfinished when one of its units is programmed or
uncorrectable but the four units of its parity member are not all PARITY units.
The end write sequence is one above the highest sequence of a HOST, GC or PAD
unit found, or the sequencer's value when that is higher.

Once the journal is live again, each of these superblocks is set CLOSED, or
RETIRING when it has an unfinished row, with its capacity, partition and stream
kept and the end write sequence above as its close sequence, and an SB_CLOSE
record is appended for it. A superblock that was open at the cut is therefore
never taken as FREE without an erase.

A second scan of the table lists every data superblock that is already
RETIRING after the walk and still holds valid units, in the list entries left
over (32 in all). Such a superblock was closed by an earlier mount that was cut
before its collection ended, or retired by a failed program. It is listed even
when the copy of its table segment shows it as a victim, because the load gives
such a victim back as RETIRING (see `Loads`_). The mount then
lets GC run on the partition of every listed RETIRING superblock, the ones it
closed and the ones it found, whatever the free count, and ends only when the
counts of all of them have fallen to zero. A RETIRING superblock is the first
victim of its partition, so the valid units of an unfinished row are relocated
before STATUS.READY rises (Recovery rule 6), even after a cut during an earlier
mount. The whole superblock is collected, not only the unfinished row.

The close can leave a partition with no free superblock for the GC stream.
While the mount collects a partition whose free count is zero, GC therefore
also takes a CLOSED superblock of it whose count is zero (a victim whose erase
was cut, for example), because its erase frees a superblock without a copy. It
takes no other CLOSED superblock before READY.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Cut during
     - What the next mount will find
   * - The walk or the scan of the open superblocks
     - Flash as before the mount, because both only read. The next mount
       repeats the same walk.
   * - The close
     - The EPOCH record of the new epoch and the SB_CLOSE records that became
       durable. Those superblocks come back CLOSED. The others come back OPEN
       and are scanned and closed again.

Sequencer and replay
--------------------

Mount is built from a sequencer (``mw_jrnl_mount``) and a replay unit. The
sequencer owns steps 1 to 6, 8 and 9. The replay owns step 7 and the open
superblock close and row relocation of step 8. The signals below are ports of
``mw_jrnl``, and ``mw_top`` connects the replay unit to them. The types are in
``mw_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - Signal
     - Dir.
     - Use
   * - ``replay_start_o``
     - out
     - One-cycle pulse that starts the replay. ``replay_ctx_o`` is stable from
       this pulse until ``replay_done_i``.
   * - ``replay_ctx_o`` (``mount_ctx_t``)
     - out
     - Oldest label Jo, the start unit (found, PPA, first sequence, epoch), the
       epoch of the newest metadata unit and the write sequence after the
       highest one of the metadata range
   * - ``replay_end_valid_i``, ``replay_end_i`` (``mount_end_t``)
     - in
     - One-cycle pulse when the walk has stopped, with G and the next write
       sequence. The write sequence must be above every write sequence on
       flash, data units included. Nothing may be appended or programmed
       before this pulse.
   * - ``replay_live_o``
     - out
     - Set once the journal has restarted at G with the EPOCH record queued,
       after the hold of a restart in the last erased superblock. The replay
       may then append records and program units.
   * - ``replay_done_i``, ``replay_error_i``
     - in
     - One-cycle pulse when the replay has finished. With the error bit the
       mount ends with MOUNT_ERROR.
   * - ``dir_req_i`` (``dir_req_t``), ``dir_req_valid_i``, ``dir_req_ready_o``
     - in, out
     - Directory lookup. The key is a map index (CKPT_MAP), a PPA value
       (CKPT_BITMAP, the bitmap bit of that unit), a superblock (CKPT_SBT), a
       block (CKPT_BBT), nothing (CKPT_PART) or a first sequence (JOURNAL).
   * - ``dir_rsp_o`` (``dir_rsp_t``), ``dir_rsp_valid_o``
     - out
     - Answers in request order: found, label (J, or the first sequence of a
       journal unit), PPA and epoch. A map index outside every partition and
       a journal slot that holds another sequence answer not found. A map or
       bitmap segment that the load zeroed answers found at label 0. The
       replay must take an answer in the cycle it is valid.
   * - ``replay_rd_i`` (``rd_req_t``), ``replay_rd_valid_i``, ``replay_rd_ready_o``
     - in, out
     - Die READs of the replay, with ``src`` RdSrcMount and tag bit 7 set. They
       share the GC read port of the die scheduler with the scan.
   * - ``rd_done_i``, ``rd_done_valid_i``
     - in
     - Read completions. The replay takes those with ``src`` RdSrcMount and
       tag bit 7 set.
   * - ``replay_ar_i``, ``replay_ar_valid_i``, ``replay_ar_ready_o``
     - in, out
     - Read address channel of m_axi for the replay. The sequencer sets ID
       bits 1:0 to 2.
   * - ``replay_r_o``, ``replay_r_valid_o``, ``replay_r_ready_i``
     - out, in
     - Read data for the replay
   * - ``replay_set_*``, ``replay_bbt_*``, ``replay_mask_*``
     - in, out
     - The superblock table set port, the bad-block write port and the member
       mask port of the journal, lent to the replay from ``replay_start_o`` to
       ``replay_done_i``

During the walk the journal accepts no record and the update pipeline gets no
journal credit, so the REPLAY operations of the update pipeline must append
nothing. The records of the relocations in step 8 are appended normally.

Mount time
----------

The scan reads every unit of the metadata range, R × members × PAGES × 4 units
in groups of one plane page per READ, and each die takes one READ at a time. The
loads read N units, and the replay reads the journal units since the oldest
label, at most those of two rounds (about 2 × N / CKPT_RATE units). Before the
first whole round is on flash, the loads write a 4 KiB burst of zeros for each
map and bitmap segment without a copy instead of reading it. Zeroing the
directory writes 16 bytes for each item slot of the configuration and 2^W × 8
bytes of journal slots (see `Recovery directory`_). The close reads
the OOB of each open superblock up to its first erased page, and the mount ends
only when every RETIRING superblock that it closed has been collected whole.

No target binds the mount time. After a flushed fill of both partitions at the
small test geometry (five metadata superblocks, CKPT_RATE 8) the mount took
1,184,678 cycles (mount_r12_time in ``make measure``).


Targets and how they are measured
=================================

.. list-table::
   :header-rows: 1
   :widths: 28 20 52

   * - Target
     - Figure
     - Measurement
   * - Update pipeline
     - one unit per 16 cycles
     - Cycles between successive map-update completions over a run of at least
       1,000 host units at a map-cache hit rate of 90% or more, with the die
       model fast enough not to limit it.
   * - Host read latency
     - 10 cycles
     - From the cycle in which the last beat of the READ's descriptor is
       accepted on ``m_axi`` to the cycle in which its first READ header is
       valid on the die port, for a unit whose map entry is cached and whose
       die's read slot is free.
   * - Free-space wait
     - 2,000 cycles
     - At 7% OP under uniform random 4 KiB writes with GC running, the longest
       time a host unit waits at the allocator for pacing debt or a free
       superblock.
   * - Power fail
     - 64,000 cycles
     - From the rising edge of ``pwr_fail_i`` with a full journal ring (three
       units, 768 records, off flash and the update pipeline waiting for space)
       to the handshake of the last unit of the last power-fail program on the
       die ports.
   * - Recovery
     - every flushed write
     - After a cut at any cycle and a mount, every WRITE covered by a
       completed FLUSH reads back its data.
