Rhine-MSE architecture
======================

Rhine-MSE sorts the traces of a seismic survey by a key built from their headers. It extracts an order-preserving key and a 32-bit trace index from every header, sorts the records into runs in local SRAM, merges the runs through a ``fan_in``-way tree in one or more passes and writes the sorted index list. A gather phase can then copy whole traces into sorted order. The block has one clock and one active-low asynchronous reset, released synchronously inside the block by ``rh_reset_sync``.

Block diagram
-------------

.. code-block:: text

      AXI4-Lite                                                     irq
          |                                                          ^
      +---v-----+  descriptors  +-----------+  commands, kill  +------+----+
      | rh_host |-------------->| rh_jobseq |----------------->|  units    |
      |         |<--------------|           |<-----------------| (reports,|
      +---------+  completions  +-----------+  reports, quiet  |  quiet)   |
                                     | windows                 +-----------+
                                     v
   headers   +------------+ keys +-----------+ runs
   --------->| rh_extract |----->| rh_rungen |--------------------------------+
             +------------+      +-----------+                                |
   runs      +----------+ leaves +----------+ root +----------+ index list    |
   --------->| rh_fetch |------->| rh_mtree |----->| rh_write |-----------+   |
             |  buffers |<-rows--+----------+      |          |           |   |
             |          |<-------rows/frees---------|          |--> rh_check|  |
             +----------+  rows  +-------------+    +----------+           |   |
                  ^------------->| rh_tiebreak |<-- tie requests          |   |
                                 +-------------+                          v   v
   traces    +-----------+                                         +-----------------+
   --------->| rh_gather |---------------------------------------->| rd/wr muxes,    |
             +-----------+                                         | window guard    |
                                                                   +--------+--------+
                                                                            |
                                                                     AXI4 master

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Function
   * - ``rh_host``
     - AXI4-Lite registers, the high and normal descriptor rings, the completion ring, the interrupt.
   * - ``rh_jobseq``
     - Validation, window derivation, four job slots, the pass plan, unit commands, reports, kill and quiet collection, completions.
   * - ``rh_extract``
     - Header reads and key normalization, trace index, input count and checksum.
   * - ``rh_rungen``
     - 16-record odd-even merge sort network, local merger over two 64 KiB halves, run writes.
   * - ``rh_fetch``
     - Run reads, one 4 KiB stream buffer per leaf, the earliest-deadline-first refill scheduler, the banked row port.
   * - ``rh_mtree``
     - ``fan_in`` - 1 merge nodes in heap order.
   * - ``rh_tiebreak``
     - Four suffix-compare engines shared by all nodes.
   * - ``rh_write``
     - Joins root records with their payload, frees buffer entries, writes runs or the index list.
   * - ``rh_check``
     - Key order, record count and index checksum of each final pass.
   * - ``rh_gather``
     - Reads traces by index and writes them in sorted order.
   * - ``rh_axi_rd_mux``, ``rh_axi_wr_mux``
     - Put the four read and four write clients on the master, apply the window guard at the grant.

Every unit takes the configuration struct ``Cfg`` (``fan_in``, ``lanes``, ``max_key``). The package ``rh_pkg`` holds the record, command and report types. Widths that depend on ``lanes`` or ``fan_in`` are array dimensions of the package types.

Records and the total order
---------------------------

A key is at most 40 bytes. Inside the block ``rh_key_rec_t`` carries the key left-aligned (key byte 0 in the top byte) and the trace index. In scratch memory a record is 16, 32 or 48 bytes, as ``doc/interface.rst`` specifies.

Inside the merge tree a record is narrow (``rh_tree_rec_t``): the pad flag, the 8-byte prefix, the run id (the leaf index) and the sequence. The sequence is the 16-byte granule at which the record starts in its leaf's 4 KiB stream buffer, with a wrap bit above it. It also serves as the handle by which the tiebreak engines and ``rh_write`` read the rest of the record. A run's unfreed records always span less than one buffer, so sequences of one run compare correctly modulo 2^9.

Every comparison uses one strict total order: pad flag, prefix, suffix (only when the key is longer than 8 bytes and the prefixes tie), run id, sequence. Runs are cut from consecutive input ranges and run generation sorts on (key, trace index), so this order equals the order of (key, trace index).

Job flow
--------

``rh_host`` reads a descriptor when ``rh_jobseq`` has a free slot, serving the high ring first. ``rh_jobseq`` validates it, derives the five windows with a shift-add multiplier, plans the run length and the passes, and writes the slot's windows. An illegal descriptor completes at once with no command to any unit.

A job then passes through three phases:

#. Front: ``rh_extract`` streams keys to ``rh_rungen``, which writes sorted runs into scratch region 0 and reports after the last write response.
#. Merge: for each pass and each group of up to ``fan_in`` runs, ``rh_jobseq`` sends the same group command to ``rh_fetch`` and ``rh_write``. A pass starts only after every write report of the previous pass. The final pass writes the index list and feeds ``rh_check``.
#. Gather, when enabled, after the final pass and the check.

Jobs overlap: while one job merges, the next one can run its front phase. The tree serves groups in the order ``rh_jobseq`` issues them. Commands and data tokens carry the slot, and each unit adopts a job's configuration when that job's first token reaches it. ``slot_key_len`` and ``slot_rec_code`` give the tree and the engines the settings of each live slot.

Run generation
--------------

``rh_rungen`` cuts the key stream into runs of the planned length and sorts each run on (key, trace index). A pipelined 16-record odd-even merge sort network takes ``lanes`` records per cycle and closes a partial last group with pads that never reach memory. The sorted 16-record blocks stream through a cascade of five two-way merge stages into one of two 64 KiB halves, which then receives a run as at most eight sorted blocks. A single eight-way pass drains a full half to the run writer while the next run fills the other half. Every stage after the sort network moves one record per cycle, and the fill never waits for the drain except when both halves hold runs.

Each group from the sort network is one 16-record block. Three group registers take the network's output, and the oldest is cut into single records, each marked when it ends its block or its run. Three credits cover the network and the registers, because a group spends 20 cycles in the network and only 16 in the cut.

Runs in flight carry a 3-bit tag into a table of eight entries, which holds the slot, the record size, the run address and the job-last flag. The front takes an entry with the first group of a run and stalls while none is free. The entry is released when the run's last record reaches the half fill, which latches the slot, size, address and job-last flag into the half when it claims it. The drain and the run writer use that copy, so a released tag can be reused at once.

Merge cascade
~~~~~~~~~~~~~

Stage ``k`` (0 to 4) merges pairs of consecutive blocks of one run. It has two stores, A and B, each of 256 x 2^k bytes, granule-packed like the halves and used as circular buffers with one write and one read per cycle. The first block of a pair is written to A and the second to B, and a run with an odd number of blocks ends with a lone block in A. A reader per store reads a record as soon as it is written and its side of the pair merger has room, so the second block is merged while it streams in. The pair merger compares the two heads and emits the smaller, and its output forms one block of the next stage.

A stage merges only when its blocks fit its stores. Stage ``k`` merges records of size code ``c`` (0, 1, 2 for 16, 32, 48 bytes) when ``k`` >= ``c``. In the other stages every block is a lone pair, and the stage passes it through store A as a queue. A full run therefore reaches the half as eight blocks at every record size.

.. list-table::
   :header-rows: 1

   * - Record
     - Run
     - Merging stages
     - Block into the half
     - Largest block in a store
   * - 16 bytes
     - 4,096
     - 0 to 4
     - 512 records, 8 KiB
     - 4 KiB in stage 4 (4 KiB store)
   * - 32 bytes
     - 2,048
     - 1 to 4
     - 256 records, 8 KiB
     - 4 KiB in stage 4 (4 KiB store)
   * - 48 bytes
     - 1,024
     - 2 to 4
     - 128 records, 6 KiB
     - 3 KiB in stage 4 (4 KiB store), 768 bytes in stage 2 (1 KiB store)

A store holds at most four blocks. Each block has a queue entry with its tag and, once its last record is written, its end pointer, so the reader marks the record that ends the block. A pair queue of four entries holds each pair's tag, whether it is lone and whether it ends the run. The writer adds a pair when the first block starts. A pair becomes lone when its first block ends its run, or at once in a stage that does not merge that size. The merger waits with a record of A until B has a head or the pair is known to be lone, so a lone block never meets a block of the next run.

The pair merger keeps a window of four records per side and, like the merge nodes of the tree, compares 64-bit slices one cycle ahead for the pairs of heads that can be current in the next cycle (both heads, A's second against B's head, A's head against B's second). A record that arrives at a side left empty is compared with the other head as it arrives, straight from the store's read data, so a side that holds a single record still pops every cycle. The drain's merge nodes do the same. The loop holds only the combine of those flags, the pop and the window shift. Once one side has given its last record of the pair, the other side pops without a compare. The flags for the next pair are the ones already computed, because the side that finished first already shows the next pair's head. No cycle is spent between pairs or between runs.

Halves and the drain
~~~~~~~~~~~~~~~~~~~~

A half is claimed by the first record of a run that leaves the cascade, provided it is free, and that record is written in the same cycle. The fill writes the run's records in order and notes where each of its blocks starts. When the run's last record is written the half is full. Eight leaves read their blocks through the half's read port, one record per cycle in round robin among leaves with room in their four-entry queues. A leaf whose block is exhausted queues its end marker without a read, so an empty leaf costs no read cycle. A tree of seven merge nodes (two four-way trees and a root) delivers the run to the run writer.

Once the next run's half is full it becomes the leaves' target, and each leaf moves to its block there as soon as it has queued the end marker of its previous run. The next run's first records thus enter the tree while the last leaves still finish the previous run. A half is free again once every leaf has queued its end marker for it. The root keeps its own copy of the run's settings and is at most one run behind the newest target, so a new target is taken only after every leaf has moved to the current one and the root has started on the run before it.

Records of a killed job are dropped where they stand: at the half fill, in the drain, whose leaves queue their end markers at once and whose root discards the run, and in the run writer. The half fill frees a half that the run was filling or that holds it full and waiting. A half that the leaves are reading is freed only by the leaves, and the leaves never start on a half whose slot is being killed in that cycle. Inside the cascade the records flow on as a dead run. The kill marks every table entry of that slot dead, and the half fill drops the dead run's records and releases its entry with the last one, independently of the halves. A group still being assembled is dropped. If the front has already sent a group of the run and not its last, it closes the run with one group holding a single pad record marked as the end of the run, so every stage sees the run end. No closing group follows a run whose last group has been sent. The closing group is sent when a credit is free, ahead of the next job's first group. Nothing of the slot is held once its table entries are dead, so quiet follows once the half fill, the drain and the run writer hold nothing of the slot. ``rh_quiet_track`` keeps the killed slots and picks the quiet.

Run generation budget
~~~~~~~~~~~~~~~~~~~~~

The figures are for ``lanes`` 4 and a full run. Each stage after the sort network takes one record per cycle, so a run occupies every stage for as many cycles as it has records, plus the latency given.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles per 4,096-record run (16 bytes)
     - Latency before its first record
     - Comparators (353-bit at ``max_key`` 40)
   * - sort network
     - 1,024 at four records per cycle
     - 20 cycles
     - 63, each split into two 177-bit halves over two cycles
   * - group cut
     - 4,096
     - 1 cycle
     - none
   * - cascade stage ``k``
     - 4,096
     - the first block of a pair (16 x 2^k records at 16 bytes) and about 5 cycles
     - 5 per stage (three window pairs, two arriving records), 25 in all, in 64-bit slices
   * - half fill
     - 4,096
     - none
     - none
   * - drain
     - 4,096 and the root's end marker
     - after the whole run is in the half
     - 35 in seven nodes, in 64-bit slices
   * - run writer
     - 4,096 (1,024 beats, 64 bursts)
     - one 1 KiB burst
     - none

The fill of run ``r`` + 1 overlaps the drain of run ``r``. A half changes hands twice per run (drain to fill and fill to drain), and each handover costs a cycle or two, so a run completes every 4,096 cycles plus those handovers and any bubble of the cascade or the drain, just under one record per cycle. Reaching one record per cycle or more would need stages that retire two records per cycle in the cascade, the half ports and the drain. The cascade holds about 500 records before the first reaches a half, and the first fill is not overlapped, so from the first key to the last write of ``N`` runs the rate is at most ``N`` / (``N`` + 1), 0.87 for eight runs of 16-byte records. At 32 and 48 bytes a run has 2,048 and 1,024 records and the same bounds hold, above the 0.80 records per cycle that extraction delivers at a 240-byte header stride. ``make test-rungen`` prints, for each record size, the rate over eight runs from the first key and the steady-state rate between the first and the last run completion, and checks the steady-state rate. It also measures runs of 16 and 32 records of 32 and 48 bytes, where the handovers recur every few dozen cycles.

The stores take 15.5 KiB of RAM beside the halves. Records are also held in registers, at 353 bits each at ``max_key`` 40: three groups of 16 (16,944 bits), the cascade windows and output registers (45 records, 15,930 bits), and the drain's leaf queues, windows and output registers (95 records, 33,630 bits), about 8.1 KiB in all. None of them is inferred as a memory above 4,096 bits.

Write backpressure stops the drain, then the fill once both halves hold runs, then the cascade and the key stream. The cascade never needs the drain to make room for a record that is already inside it, so it cannot deadlock against the halves.

Merge phase
-----------

``rh_fetch`` gives each run of a group one leaf, one stream buffer and one AXI ID. As soon as a leaf has issued the last burst of its current run it may start the same leaf's run of the next group, behind an end marker. Records are decoded as their beats arrive: the prefix goes into the leaf's record queue and the whole record stays in the stream buffer. The leaf emits blocks of ``lanes`` records and closes a run that is not a multiple of ``lanes`` with pad records, as in the padded frames scheme ("Padded Frames: A Novel Algorithm for Stable Scheduling in Load-Balanced Switches", IEEE/ACM Transactions on Networking, 2008, Section IV). Only the idea of closing a short frame with flagged filler is taken from it.

The refill scheduler picks, among leaves with data left and room for a burst, the one whose last received record has the smallest prefix. The tree consumes keys in ascending order, so this prefix forecasts when the buffer will drain, and the rule is earliest deadline first ("An Efficient Packet Scheduling Algorithm With Deadline Guarantees for Input-Queued Switches", IEEE/ACM Transactions on Networking, 2007, Section I, where EDF is the baseline). Only the earliest-deadline-first rule is taken from it. A leaf that has received nothing for its run goes first, and ties rotate round robin.

Each merge node keeps a window of the next ``lanes`` records of each input. Its one-cycle select compares window A's record i with window B's record ``lanes`` - 1 - i, counts the records that A contributes (k), and advances A by k and B by ``lanes`` - k. Both windows then enter a ``lanes`` + ``lanes`` odd-even merge network that is pipelined outside the loop, and the lower ``lanes`` records go up to the parent's input FIFO.

A node checks every pair of records across its two windows for a prefix tie. When one exists and the key is longer than 8 bytes, the node holds its step and asks a tiebreak engine to rank all real records of both windows. The step that follows uses the ranks in every comparison. Records from the same input that tie on their prefix are never reordered, because the node orders them by window position. A request covers only the two windows, so a waiting node holds fewer than ``lanes`` records on a starved input. This keeps the stream-buffer bound below.

``rh_tiebreak`` has four engines. Requests from higher tree levels win. An engine reads each record's suffix from the stream buffer through the banked row port and returns the rank of every record in the total order.

``rh_write`` reads the whole record of each real root record through the banked port, joins it, frees its buffer entries in run order with slot and sequence, and packs records (intermediate pass) or 4-byte indexes (final pass) into bursts. It raises AWVALID only with the whole burst buffered, keeps up to 16 bursts outstanding, and opens each group with a short burst.

Banked row port
~~~~~~~~~~~~~~~

Each stream buffer is split by row parity into two sub-banks, each serving one row read per cycle. ``rh_write`` owns the lowest-numbered ports and always wins, so write progress never depends on the engines. Every port that asks for the same row in the same cycle is granted with the winner. Read data appears two cycles after the grant.

Stream-buffer bound
~~~~~~~~~~~~~~~~~~~

In a stalled tree every node on the path from a starved run to the root waits on its input towards that run, so that input holds fewer than ``lanes`` records, and every pipeline on the path drains into the FIFO above it. The run's records in the tree are then fewer than levels x ``lanes`` plus the FIFO contents on the path. At ``fan_in`` 64, ``lanes`` 8 and 48-byte records this is 6 x 7 x 48 = 2,016 bytes plus one 128-byte beat, within 4 KiB.

Memory traffic
--------------

The read multiplexer serves ``rh_host``, ``rh_extract``, ``rh_fetch`` and ``rh_gather``, and the write multiplexer ``rh_host``, ``rh_rungen``, ``rh_write`` and ``rh_gather``. The AXI ID is the client number and the client's own tag. Every client reserves room for all data of a read burst before it issues the burst and takes write responses at once, so RREADY and BREADY stay high. The write multiplexer passes W beats in AW order.

The window guard acts where the multiplexer grants a request. A request outside the slot's windows is not sent. The multiplexer answers it locally (SLVERR beats for a read, and for a write an SLVERR response after the burst's data has been taken and discarded) and reports a window fault to ``rh_jobseq``.

Errors and abort
----------------

``rh_jobseq`` ends a job on any error report, on a window fault and on an abort. It pulses ``kill`` with the slot to every unit. Each unit drops that slot's commands and tokens, issues no new request for it, takes the responses of its bursts in flight and then pulses ``quiet``. Once all eight units are quiet, ``rh_jobseq`` completes the job and frees the slot. The abort is matched against the live slots in the same cycle in which completions are committed, so a job either completes normally or is aborted, never both.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Item
     - Need
     - Plan
   * - clock
     - 2.5 ns at the slow corner
     - the node loop is one rank of 64-bit compares, a priority encode and the window shift; wide compares elsewhere are split over stages
   * - use case 1
     - 3.6 records per cycle at the root, 200-cycle read latency
     - the read bus carries four 16-byte records per beat, so it must be 90 % busy; 12.8 KB in flight is 13 of the 32 bursts
   * - use case 2
     - 1.0 record per cycle with every prefix tied
     - every step of every node needs one tiebreak request
   * - use case 3
     - at most 256 idle write cycles between jobs
     - the next job's runs are buffered behind the current job's end markers and the tree does not flush
   * - use case 4
     - abort acknowledged within 4,096 cycles
     - at most 32 read and 16 write bursts to drain

Storage
-------

.. list-table::
   :header-rows: 1

   * - Memory
     - Size at the default
     - Ports
   * - run generation halves
     - 2 x 64 KiB
     - one write, one read
   * - run generation cascade stores
     - 2 x (256 + 512 + 1,024 + 2,048 + 4,096) bytes, 15.5 KiB
     - one write, one read
   * - run generation group registers, windows and leaf queues
     - 188 records in registers, about 8.1 KiB at ``max_key`` 40
     - registers
   * - stream buffers
     - ``fan_in`` x 4 KiB in two sub-banks each
     - one write, one read per sub-bank
   * - leaf record queues
     - ``fan_in`` x up to 256 prefixes
     - one write, one read
   * - gather reorder buffer
     - 32 x 1 KiB
     - one write, one read

Every array sits behind ``rh_ram_1r1w`` or ``rh_ram_1p``.
