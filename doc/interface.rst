Rhine-MSE interface
===================

Rhine-MSE is a memory-to-memory sort engine. Software places job descriptors in host memory rings and rings a doorbell. For each job the block reads a header array, sorts the traces by a key built from header fields, writes the sorted trace indexes to an index list and, when asked, copies whole traces into sorted order. Each job ends with one entry in the completion ring. This document specifies everything that is visible at the ports, in the registers and in memory. It is the reference for the testbench and the reference model.

Ports
-----

The top module is ``rh_top``. Every port is synchronous to ``clk_i``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - Clock, 400 MHz nominal.
   * - ``rst_ni``
     - in
     - logic
     - Active-low asynchronous reset. It is also ARESETn of the AXI4 master and of the AXI4-Lite slave.
   * - ``reg_req_i``
     - in
     - ``axil_req_t``
     - AXI4-Lite slave requests, 32-bit data, 12 significant address bits.
   * - ``reg_rsp_o``
     - out
     - ``axil_rsp_t``
     - AXI4-Lite slave responses.
   * - ``axi_req_o``
     - out
     - ``axi_req_t``
     - AXI4 master requests. The read channels form the read master and the write channels form the write master. Data width is LANES x 128 bits.
   * - ``axi_rsp_i``
     - in
     - ``axi_rsp_t``
     - AXI4 master responses.
   * - ``irq_o``
     - out
     - logic
     - Level interrupt, high while any enabled interrupt status bit is set.

The request and response types are type parameters. ``rtl/common/rh_axi_typedef.svh`` holds the macros ``RH_AXI_TYPEDEF`` and ``RH_AXIL_TYPEDEF`` that build them. The AXI4 types must use a 48-bit address, a 10-bit ID (``rh_pkg::RhAxiIdW``) and LANES x 128 data bits.

Parameters
----------

``Cfg`` is of type ``rh_pkg::rh_cfg_t``.

.. list-table::
   :header-rows: 1

   * - Field
     - Default
     - Legal values
     - Meaning
   * - ``fan_in``
     - 32
     - 8, 16, 32, 64
     - Runs merged per pass (leaves of the merge tree).
   * - ``lanes``
     - 4
     - 2, 4, 8
     - Records per cycle and bus width in units of 128 bits.
   * - ``max_key``
     - 40
     - 8 to 40
     - Longest key in bytes.

AXI4 master behavior
--------------------

Every request is an INCR burst of full bus beats (AxSIZE is log2 of LANES x 16) with AxCACHE 0 and AxPROT 0. A burst never crosses a 4 KiB boundary and moves at most 1 KiB. Write strobes cover only the bytes that the block means to change.

RREADY and BREADY are high whenever the block is out of reset. Write data follows the order of the write addresses, and AWVALID is raised only when the whole burst's data is held inside the block. A W beat can reach the port before its AW, as AXI4 allows, so the memory system must accept write data ahead of the address. The block never issues a read and a write to the same address at the same time within one job, except as described under memory ordering below.

While ``rst_ni`` is low, and at the first three rising clock edges at which it is sampled high, every VALID and READY output of the block is sampled low. From the fourth such edge RREADY and BREADY are sampled high, and an access started at any time after reset is served normally.

AXI IDs
~~~~~~~

Every AR and AW carries a 10-bit ID made of three fields.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 9:8
     - slot
     - Job slot that owns the request, 0 to 3. Descriptor reads and completion writes belong to no job and carry 0.
   * - 7:6
     - client
     - Issuing client. On reads 0 host, 1 extract, 2 fetch, 3 gather. On writes 0 host, 1 run generation, 2 writer, 3 gather.
   * - 5:0
     - tag
     - Tag chosen by the client.

Client 0 issues only descriptor reads and completion writes. Every request of clients 1 to 3 belongs to the job in the slot named by its slot field and lies inside that job's windows. A descriptor is accepted into the lowest-numbered free slot, and STATUS bits 7:4 show the busy slots.

The memory system must return RID and BID equal to the ARID and AWID of the burst, as AXI4 requires. The block routes every response by its client and tag fields and counts the bursts in flight by client and slot. Responses with different IDs may return in any order. Beats of one ID must return in request order. Read data of different IDs may be interleaved beat by beat, as AXI4 allows, and every read client takes interleaved data.

At any time, the outstanding bursts of one client and tag carry one slot. A read burst is outstanding from its AR to its last R beat, and a write burst from its AW to its B. Because of this rule, the responses of one client and tag keep their request order, although the slot field is part of the ID.

Fetch and the writer never open one tag under two slots, so they can start bursts of a new job while older bursts are outstanding. Every other client is held at a slot change. A request of a held client under a new slot is issued only after every earlier burst of that client has been answered, with its last R beat, its B or a local answer after a window fault. The held clients are the host, extract and gather on reads and the host, run generation and gather on writes.

Registers
---------

Registers are 32 bits wide at word addresses. Reads of undefined addresses return 0 and writes to them are ignored. Both give OKAY. Byte strobes are ignored and a write always writes the whole register.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x52484D53
     - Block identification.
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - Major version in bits 31:16, minor in 15:0.
   * - 0x008
     - CONFIG
     - RO
     - per Cfg
     - ``fan_in`` in bits 7:0, ``lanes`` in bits 11:8, ``max_key`` in bits 23:16.
   * - 0x010
     - CTRL
     - RW
     - 0
     - Bit 0 enables the high-priority ring, bit 1 the normal ring, bit 2 the completion ring.
   * - 0x014
     - STATUS
     - RO
     - 0x1
     - Bit 0 idle, bit 1 high ring stopped by an error, bit 2 normal ring stopped by an error, bit 3 completion ring full, bits 7:4 busy slots, bit 8 completion ring stopped by write errors, bit 9 high ring descriptor being read or waiting, bit 10 the same for the normal ring, bit 11 completion write attempt in progress.
   * - 0x018
     - IRQ_STATUS
     - RW1C
     - 0
     - Bit 0 completion written, bit 1 descriptor ring error, bit 2 abort not found, bit 3 completion ring stopped.
   * - 0x01C
     - IRQ_ENABLE
     - RW
     - 0
     - Enables for the IRQ_STATUS bits.
   * - 0x020
     - ABORT
     - WO
     - n/a
     - Writing a descriptor tag aborts the job in flight with that tag.
   * - 0x024
     - GLOBAL
     - RW
     - 0x1
     - Bit 0 enables the output check. Bits 12:8 cap the run length at 2 to that power (0 is no cap, values 1 to 3 act as 4). A job takes both when its descriptor is accepted, as described under descriptor rings.
   * - 0x040, 0x044
     - HRING_BASE_LO, HI
     - RW
     - 0
     - High ring base address, 128-byte aligned, bits 47:0.
   * - 0x048
     - HRING_SIZE
     - RW
     - 0
     - Log2 of the number of entries, 1 to 16.
   * - 0x04C
     - HRING_HEAD
     - RW
     - 0
     - Next entry the block reads. Advanced by the block.
   * - 0x050
     - HRING_TAIL
     - RW
     - 0
     - Next entry software fills. Writing it is the doorbell.
   * - 0x060 to 0x070
     - NRING_*
     - RW
     - 0
     - Normal ring, laid out as the high ring.
   * - 0x080, 0x084
     - CRING_BASE_LO, HI
     - RW
     - 0
     - Completion ring base address, 32-byte aligned, bits 47:0.
   * - 0x088
     - CRING_SIZE
     - RW
     - 0
     - Log2 of the number of completion entries, 1 to 16.
   * - 0x08C
     - CRING_HEAD
     - RW
     - 0
     - Next entry software reads. Advanced by software.
   * - 0x090
     - CRING_TAIL
     - RW
     - 0
     - Next entry the block writes. Advanced by the block.
   * - 0x0C0
     - PERF_CYCLES
     - RO
     - 0
     - Free-running cycle counter, low 32 bits.
   * - 0x0C4
     - PERF_JOBS
     - RO
     - 0
     - Completions written.
   * - 0x0C8
     - PERF_RECORDS
     - RO
     - 0
     - Index entries written by final passes.
   * - 0x0CC
     - PERF_WR_IDLE
     - RO
     - 0
     - Cycles with a job in flight and no write beat accepted.

Ring base, size, head and tail registers take writes only while their ring is disabled in CTRL, except the doorbell registers HRING_TAIL, NRING_TAIL and CRING_HEAD, which take writes at any time. A descriptor ring's BASE, SIZE and HEAD also ignore writes while STATUS shows a descriptor of that ring being read or waiting (bit 9 or 10), and CRING_BASE, CRING_SIZE and CRING_TAIL ignore writes while a completion write attempt is in progress (bit 11). Other writes to them are ignored. Head and tail values are entry indexes taken modulo the ring size. A ring holds at most size minus one entries, so it is empty when head equals tail.

Setting a reserved bit has no effect. A SIZE register reads back the value written, and a value outside 1 to 16 acts as 1. ABORT reads as 0.

Descriptor rings
~~~~~~~~~~~~~~~~

A descriptor is 128 bytes at ring base plus index x 128. The block reads descriptors while the ring is enabled, the ring is not empty and a job slot is free. It reads one descriptor at a time and serves the high ring before the normal ring. A descriptor read starts only after the previous descriptor has been accepted or its read has failed. A descriptor that has been read is accepted into a slot as soon as the previous descriptor has been validated. The block advances HEAD in the cycle of acceptance, so a read of HEAD returns the next index from the following cycle. HEAD therefore passes a descriptor when its job enters a slot, and the entry at HEAD may already have been read. From the cycle after a read starts until the acceptance or the failed read, STATUS bit 9 (high ring) or 10 (normal ring) is set. A descriptor read that returns SLVERR or DECERR stops that ring. The block clears the ring's enable bit, sets the ring's stopped bit in STATUS and sets IRQ_STATUS bit 1. HEAD keeps pointing at the failed entry. Writing the enable bit again clears the stopped bit and resumes fetching at HEAD.

Each job takes the GLOBAL register (output check enable and run cap) as it stands in the cycle in which its descriptor is accepted. This is the last cycle in which HEAD of its ring still points at the descriptor. A GLOBAL write changes the register at the clock edge at which the block raises its write response (BVALID). A write that changes the register at the same edge at which HEAD moves past the descriptor applies only to later descriptors. The job keeps the value it took to its end. Software can therefore rely on two rules:

* A GLOBAL write whose response has returned before the doorbell that publishes a descriptor applies to that descriptor.
* A GLOBAL write issued after a read of HEAD has returned does not apply to the descriptors that this HEAD value had passed.

A descriptor that lies between HEAD and TAIL when GLOBAL is written can take either value. To change GLOBAL between two jobs, software waits until HEAD has passed the first descriptor, then writes GLOBAL and then rings the doorbell for the second.

A doorbell is the TAIL write. Entries between HEAD and the new TAIL must be in memory before the write, and must not change until HEAD has passed them. A TAIL write that makes the ring look empty or that moves TAIL past HEAD is accepted as written, so software must never give the block more than size minus one entries.

Completion ring
~~~~~~~~~~~~~~~

Every accepted descriptor gets exactly one 32-byte completion entry, written at ring base plus TAIL x 32, after which TAIL advances and IRQ_STATUS bit 0 is set. Completions are written as jobs end, in any order, so software matches them by tag. When the ring is full (TAIL plus one equals HEAD) or disabled, finished jobs wait and keep their slots. Nothing is lost. STATUS bit 3 shows a full ring.

The completion entry is written before TAIL moves, and TAIL moves only after the entry's write response has returned OKAY. A completion write that returns an error is sent again. After 16 error responses in a row for one entry the completion ring stops. The block clears CTRL bit 2, sets STATUS bit 8 and sets IRQ_STATUS bit 3. The entry is held inside the block with no write outstanding, and TAIL does not move. While the ring is stopped, CRING_BASE, CRING_SIZE, CRING_HEAD and CRING_TAIL take writes, so software can move the ring. Writing CTRL bit 2 again clears STATUS bit 8. As soon as the ring then has room, the held entry is sent to ring base plus TAIL x 32, as it stands at that time, with a fresh count of 16. An entry whose write has started is finished in this way even if software clears CTRL bit 2 meanwhile. STATUS bit 11 is set while a write attempt is in progress.

Descriptor
----------

All fields are little-endian. Reserved bytes should be zero and are ignored.

.. list-table::
   :header-rows: 1

   * - Offset
     - Bytes
     - Field
     - Description
   * - 0x00
     - 4
     - tag
     - Software's tag, returned in the completion and used by ABORT.
   * - 0x04
     - 4
     - flags
     - Bit 0 enables gather. Other bits are reserved.
   * - 0x08
     - 4
     - count
     - Number of traces (records), 0 to 2^32 - 1.
   * - 0x0C
     - 1
     - field_count
     - Number of key fields, 1 to 8.
   * - 0x0D
     - 1
     - run_log2
     - Run length as a power of two. 0 selects the largest for the record size.
   * - 0x10
     - 8
     - hdr_base
     - Address of header 0. Bits 47:0 are used, any byte alignment.
   * - 0x18
     - 4
     - hdr_stride
     - Bytes from one header to the next, 1 to 65,536.
   * - 0x1C
     - 4
     - trace_len
     - Trace length in bytes, 240 to 65,536.
   * - 0x20
     - 8
     - trace_base
     - Address of trace 0. Bits 47:0 are used, any byte alignment.
   * - 0x28
     - 8
     - scratch_base
     - Scratch area. Bits 47:0 are used, 4 KiB aligned.
   * - 0x30
     - 8
     - scratch_size
     - Scratch area size in bytes. Bits 47:0 are used.
   * - 0x38
     - 8
     - index_base
     - Output index list. Bits 47:0 are used, 4-byte aligned.
   * - 0x40
     - 8
     - trace_out_base
     - Output traces when gather is enabled. Bits 47:0 are used, any byte alignment.
   * - 0x48
     - 32
     - fields
     - Eight key field words of 4 bytes, field 0 first.

A key field word has these bits.

.. list-table::
   :header-rows: 1

   * - Bits
     - Name
     - Description
   * - 7:0
     - offset
     - Byte offset of the field in the header.
   * - 9:8
     - size
     - Log2 of the size in bytes (1, 2, 4 or 8).
   * - 10
     - big_endian
     - 1 for big-endian, 0 for little-endian.
   * - 12:11
     - type
     - 0 unsigned, 1 two's complement, 2 IEEE 754 float (binary32 at 4 bytes, binary64 at 8), 3 reserved.
   * - 13
     - descending
     - 1 sorts the field in descending order.

Keys
----

Each field is read from the header in its byte order and mapped to an unsigned big-endian byte string of the same size that sorts the same way. Unsigned fields are kept. Two's-complement fields get the sign bit inverted. Float fields get every bit inverted when the sign bit is set, and only the sign bit inverted otherwise, which gives the IEEE 754 totalOrder (negative NaNs first, then negative infinity, negative numbers, negative zero, positive zero, positive numbers, positive infinity and positive NaNs). Descending fields are then inverted bit by bit. The key is the concatenation of the mapped fields in field order. Its length is the sum of the field sizes, 1 to ``max_key`` bytes.

Keys compare as byte strings of equal length, first byte most significant. The sort is stable: records with equal keys keep the order of their trace indexes. The trace index of the header at hdr_base + i x hdr_stride is i.

Record formats
~~~~~~~~~~~~~~

Intermediate runs in scratch hold records of 16, 32 or 48 bytes, chosen by key length.

.. list-table::
   :header-rows: 1

   * - Key length
     - Record
     - Bytes 0 to K-1
     - Next 4 bytes
     - Last 4 bytes
   * - 1 to 8
     - 16 bytes
     - key, zero padded to 8
     - trace index, little-endian
     - zero
   * - 9 to 24
     - 32 bytes
     - key, zero padded to 24
     - trace index, little-endian
     - zero
   * - 25 to 40
     - 48 bytes
     - key, zero padded to 40
     - trace index, little-endian
     - zero

Key byte 0 is at the lowest address of the record.

Job processing
--------------

The run length L is 2 to the power min(R, C, G), where R is run_log2 (or 12, 11 or 10 for 16, 32 or 48-byte records when run_log2 is 0), C is 12, 11 or 10 by record size, and G is the run cap that the job took from GLOBAL, when it is not zero. A cap below 4 acts as 4, so a run holds at least 16 records. The records are cut into ceil(count / L) runs of consecutive trace indexes. Run generation writes the sorted runs back to back into scratch region 0. Each merge pass merges groups of up to ``fan_in`` consecutive runs into one run. Passes alternate between region 0 and region 1. The pass that leaves one run is the final pass and writes the index list instead. A job has at least one merge pass.

A region is count x record size rounded up to a multiple of 4 KiB. Region 0 starts at scratch_base and region 1 follows it. A job with one pass needs one region of scratch and any other job needs two.

The index list holds count 4-byte little-endian trace indexes in sorted order at index_base. When gather is enabled, trace i (trace_len bytes at trace_base + i x trace_len) is then copied to trace_out_base + k x trace_len, where k is its position in the index list.

A job with zero records completes with status OK after validation and causes no memory traffic.

Validation
~~~~~~~~~~

Descriptors are validated before any header read or output write. The first failing check, in this order, gives the completion status, unless the job is aborted first (see abort).

.. list-table::
   :header-rows: 1

   * - Check
     - Status
   * - field_count is 1 to 8
     - 0x01 BAD_FIELD_COUNT
   * - every used field has type 0 to 2, and type 2 only at 4 or 8 bytes
     - 0x02 BAD_FIELD
   * - every used field has offset + size at most hdr_stride and at most 256
     - 0x03 FIELD_OUTSIDE
   * - the key length is at most ``max_key``
     - 0x04 KEY_TOO_LONG
   * - hdr_stride is 1 to 65,536 and trace_len is 240 to 65,536
     - 0x05 BAD_TRACE_LEN
   * - run_log2 is 0 or 4 to 31
     - 0x06 BAD_RUN_LEN
   * - scratch_base is 4 KiB aligned and index_base is 4-byte aligned
     - 0x0A BAD_ALIGN
   * - scratch_size covers the regions the job needs
     - 0x07 SCRATCH_SMALL
   * - no window extends past 2^48
     - 0x08 ADDRESS_WRAP
   * - no write window overlaps another window
     - 0x09 WINDOW_OVERLAP

Windows
~~~~~~~

A job has five address windows. Each exact extent runs from its base up to, not including, its end, and is rounded outward to bus-beat boundaries (base down and end up to a multiple of LANES x 16).

.. list-table::
   :header-rows: 1

   * - Window
     - Exact extent
     - Access
   * - header
     - hdr_base to hdr_base + (count - 1) x hdr_stride + E, where E is the largest offset + size of the fields
     - read
   * - trace
     - trace_base to trace_base + count x trace_len (gather only)
     - read
   * - scratch
     - scratch_base to scratch_base + scratch_size
     - read and write
   * - index
     - index_base to index_base + 4 x count
     - write, and read by gather
   * - trace output
     - trace_out_base to trace_out_base + count x trace_len (gather only)
     - write

Windows of zero size do not exist. A write window overlapping any other window of the job, after rounding, is illegal. Software must give the block the rounded extents as valid memory, although writes change only bytes inside the exact extents.

Every AR and AW of a job is checked against the job's windows as the byte range from AxADDR to AxADDR + (AxLEN + 1) x 2^AxSIZE - 1. The range must lie inside one window that allows the access. A request that fails is not sent. Reads are answered inside the block with SLVERR beats and writes with an SLVERR response after their data is discarded. A local answer is given only after every earlier burst of the same client and slot has returned, so responses of one AXI ID keep their order. The job then ends with status WINDOW_FAULT. Descriptor and completion accesses are made only inside the ring's area and are not checked against job windows.

Completion entry
----------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Bytes
     - Field
     - Description
   * - 0x00
     - 4
     - tag
     - The descriptor's tag.
   * - 0x04
     - 1
     - status
     - Status code.
   * - 0x05
     - 3
     - detail
     - Status detail.
   * - 0x08
     - 4
     - count
     - Records written to the index list (count on OK, otherwise 0).
   * - 0x0C
     - 4
     - checksum
     - Index checksum of the output on OK, otherwise 0.
   * - 0x10
     - 16
     - reserved
     - Written as zero.

The index checksum is the sum modulo 2^32 of h(i) = i XOR (i << 11), truncated to 32 bits, over every index i.

.. list-table::
   :header-rows: 1

   * - Status
     - Name
     - Meaning
   * - 0x00
     - OK
     - The job finished and passed its checks.
   * - 0x01 to 0x0A
     - validation
     - The descriptor was refused. No header read and no output write took place.
   * - 0x10
     - BUS_ERROR
     - A job access returned SLVERR or DECERR. Detail bits 1:0 give the AXI response and bits 5:2 the unit.
   * - 0x11
     - WINDOW_FAULT
     - A request fell outside the job's windows. Detail bits 5:2 give the unit.
   * - 0x12
     - CHECK_ERROR
     - The output check failed. Detail bit 0 is the key order, bit 1 the count and bit 2 the checksum. The output was written.
   * - 0x13
     - ABORTED
     - The job was aborted.

Detail bits that a status does not define are zero. Unit numbers in the detail field are 0 host, 1 extract, 2 run generation, 3 fetch, 4 writer, 5 gather.

Abort
-----

Writing a tag to ABORT aborts the job in flight that carries that tag. A job is in flight from its acceptance into a slot, at the edge at which HEAD moves past its descriptor, until its completion is committed. A completion is committed when its entry is handed to the completion writer, before the first write attempt, and the slot is freed then. An ABORT is matched against the jobs in flight in the cycle after the edge that raises its write response. It therefore finds a job whose descriptor HEAD has passed at that edge or earlier. A completion committed in the matching cycle wins, so a job either ends normally or ends with status ABORTED, never both. An ABORT matched before the commit gives ABORTED to every job, a refused descriptor included. An abort that matches no job in flight sets IRQ_STATUS bit 2 and is otherwise ignored. When two jobs in flight carry the same tag, the abort applies to the older one.

An aborted job stops issuing requests, its bursts already issued are completed, and its completion is written within 4,096 cycles of the ABORT write when the memory system answers in time. After the completion no request of that job is issued. Read bursts of the job's merge reads can still be outstanding after its completion. Their data is discarded, and STATUS bit 0 stays clear until they are answered. Other jobs are not affected and their results are exact. Output already written by the aborted job stays in memory.

Errors
------

A bus error on a job access ends the job as if it was aborted, with status BUS_ERROR. Its completion is written within 4,096 cycles of the error response when the memory system answers in time. A failed output check ends it with CHECK_ERROR after the output was written. Errors never affect other jobs.

Memory ordering
---------------

Within a job, every read of data that the job wrote follows the write response of that data. Between jobs the block imposes no order, so the windows of jobs in flight must not overlap. The block does not check this, and the outcome of overlapping jobs is undefined.

Concurrent events
-----------------

.. list-table::
   :header-rows: 1

   * - Events
     - Outcome
   * - ABORT matched in the cycle in which the job's completion is committed
     - The completion is committed first and the abort is ignored with IRQ_STATUS bit 2.
   * - ABORT of a job whose completion entry is being written or is held
     - Ignored with IRQ_STATUS bit 2, because the completion is committed.
   * - ABORT of a tag whose descriptor HEAD has not passed
     - Ignored with IRQ_STATUS bit 2, also when the descriptor has already been read.
   * - ABORT that takes effect at the edge at which HEAD moves past the descriptor
     - The abort finds the job.
   * - ABORT and a bus error of the same job
     - The job ends ABORTED if the ABORT is matched before the block has taken the error, and BUS_ERROR if the error is taken first or in the same cycle. The error is taken a few cycles after its response, so an ABORT written around that time can give either status. An ABORT matched after the error was taken finds the job and has no further effect.
   * - bus errors of one job from two units
     - The detail names the unit whose error the block takes first, and the unit with the lower number if both are taken in the same cycle. An error of extract, run generation, fetch or the writer is taken one to three cycles after its response, so responses of two of these units that arrive within three cycles of each other can give either unit.
   * - window fault of a job that is ending on a bus error
     - The job ends WINDOW_FAULT.
   * - TAIL write while the block reads that ring
     - The block sees the new TAIL from the next cycle. Entries are fetched in ring order.
   * - finished job with the completion ring full
     - The job waits in its slot until software advances CRING_HEAD.
   * - GLOBAL write while a descriptor is being read or waits for validation
     - The write applies to the job only if it changes GLOBAL before the clock edge at which HEAD moves past the descriptor.
   * - IRQ_STATUS clear and a new event for the same bit in one cycle
     - The bit stays set.
   * - ring disabled while one of its descriptors is being read or waits for acceptance
     - The read completes, the descriptor is accepted with GLOBAL as it stands in the cycle of acceptance, and HEAD advances. Writes to that ring's BASE, SIZE and HEAD are ignored until then.
   * - CRING_BASE, CRING_SIZE or CRING_TAIL write while a completion write attempt is in progress
     - Ignored, also when CTRL bit 2 is clear.
   * - descriptor read error, or the completion ring stop, and a CTRL write in the same cycle
     - The ring stops and its enable bit is cleared.
   * - two jobs whose windows overlap
     - Undefined, as stated under memory ordering.
   * - reset with transactions outstanding
     - Outstanding transactions are abandoned. The memory system must be reset with the block.

Reset
-----

Reset clears every register to its reset value, disables all rings and frees all slots. A reset with transactions outstanding abandons them, so the memory system must then be reset with the block, as stated under concurrent events.

STATUS bit 0 (idle) is set when no slot is busy, no descriptor is being read or waits for acceptance, no completion entry is being written or held, and no AXI transaction is pending or outstanding. To reset the block alone while the memory system keeps running, software brings it to idle with both descriptor rings disabled:

#. Write CTRL with bits 0 and 1 cleared and bit 2 set. No descriptor read starts after the edge that raises the write response. The request of a read that started before that edge can still reach the AXI port after the response, once the requests queued ahead of it in the read multiplexer have been sent.
#. Wait until STATUS bits 9 and 10 are clear. A descriptor read in progress at step 1 has then been accepted or has failed, and HEAD no longer moves.
#. Read HEAD of both rings and write ABORT with the tag of every job whose descriptor HEAD has passed and whose completion has not arrived. An ABORT of a job whose completion is already committed misses with IRQ_STATUS bit 2, and that completion still arrives.
#. Wait for the completions of those jobs, and then until STATUS bit 0 is set. Read bursts of an aborted job that are still outstanding after its completion keep bit 0 clear until they are answered.

The completion ring must stay enabled throughout, and software must keep reading its entries and advancing CRING_HEAD. A finished or aborted job keeps its slot until its completion is committed, so with the completion ring disabled or full the block never becomes idle. If the completion ring stops after write errors (STATUS bit 8), software moves it to memory that takes the writes (CRING_BASE, CRING_SIZE, CRING_HEAD and CRING_TAIL) and sets CTRL bit 2 again. The held entry and the waiting completions are then written there. Otherwise the memory system must be reset with the block.
