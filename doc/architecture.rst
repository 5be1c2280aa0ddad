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
             |  buffers |        +----------+      |          |           |   |
             |          |<----granules, frees-------|          |--> rh_check|  |
             +----------+ words  +-------------+    +----------+           |   |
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
     - Run reads, one 4 KiB stream buffer per leaf, the earliest-deadline-first refill scheduler, the word banks with their engine word ports and write granule ports.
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
     - Put the four read and four write clients on the master through one shared grant stage (``rh_axi_grant``), which applies the window guard and the slot hold.

Every unit takes the configuration struct ``Cfg`` (``fan_in``, ``lanes``, ``max_key``). The package ``rh_pkg`` holds the record, command and report types. Widths that depend on ``lanes`` or ``fan_in`` are array dimensions of the package types.

The struct types that ``rh_fetch`` hands to its leaves, and the record and item types of ``rh_rungen``, are declared in a package of the unit (``rh_fetch_pkg``, ``rh_rungen_pkg``), as those of ``rh_extract`` are in ``rh_extract_pkg``. A package takes no parameter, so the types whose widths follow ``Cfg`` sit in a class of the package and are named with the configuration, as in ``rh_fetch_types#(Cfg)::desc_t``.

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

Changeover
~~~~~~~~~~

No unit drains between the final pass of one job and the final pass of the next. ``rh_jobseq`` loads the next job's check command into its command register and sends that job's group commands at once. It does not wait for ``rh_check`` to take the check command, which happens only when ``rh_check`` has finished the previous job. A leaf starts the next job's run as soon as the previous job's run has issued its last burst, so the new records are already in the stream buffers when the previous job's end markers pass. A merge node forwards an end marker once both of its inputs hold one, and the next job's records follow directly. ``rh_write`` opens the new index list with a one-beat burst and does not wait for the previous job's write responses.

The slot is part of the AXI ID, so bursts of two jobs may be answered in any order. A leaf (one ID per leaf and slot) therefore issues the first burst of another job's run only when its bursts of the previous job have returned. ``rh_write`` puts the group index into the tag of every write burst and counts the write responses per group, so it takes them in any order.

The check command register holds one command. A third final pass therefore waits until ``rh_check`` has taken the second job's check command, that is until the first job's output has been checked.

Extraction
----------

``rh_extract`` reads the key span of every header, which runs from the lowest field offset to the end of the highest field and is at most 256 bytes, and sends up to ``lanes`` key records per cycle to ``rh_rungen``. It has four parts: the request generator (``rh_extract_req``), the read data tagger (``rh_extract_beat``), the span assembler (``rh_extract_span``) and one key select per lane (``rh_extract_key``).

Reads
~~~~~

On a command the request generator takes one field per cycle to find the span and each field's offset inside it and its position in the key. A shift-add multiplier forms (count - 1) x stride in the same 17 cycles. A job is dense when the gap between two spans is shorter than a beat, and its whole range is then read in bursts that stop at 1 KiB boundaries. Any other job reads each span on its own, in two bursts if the span crosses a 1 KiB boundary. A burst is issued only when the 8 KiB read data buffer has room for all its beats.

The tagger keeps one 6-bit entry per burst in flight (slot, step, job end, marker) and takes the end of a burst from RLAST. Each beat enters the read data buffer with its step: the first beat of the job, the next beat in memory, or a jump to the beat that holds the next header's span. A killed or failed job leaves a marker instead of its remaining bursts, so the span assembler can close the job.

Span assembly
~~~~~~~~~~~~~

The span assembler holds the two newest beats and the positions of the next ``lanes`` + 1 headers relative to them. Every cycle it sends, as one group, the headers whose spans end in the newest beat, up to ``lanes`` of them, and it moves to the next beat once no further header ends in the current one. On a jump the positions move so that the next header's span starts in the newest beat. Only a job that reads each span on its own jumps, and such a job ends at most one header per beat, so after an emit the next header is the one in lane 1.

Lane 0 cuts every field at its own position from the two newest beats, an 8-byte window at a byte address of log2(beat) + 1 bits. A span of at most one beat lies whole in the two beats when it ends, so its fields are cut then. A wider span ends in a beat of its own, and each of its fields is cut in the beat that brings the field's last byte and held until the span ends. A field of the next header can arrive in the beat that ends the current one, so once a field is held, lane 0 watches the next header's position for that field.

Lane ``j`` above 0 only holds headers with a stride of at most (beat - 1) / ``j`` bytes, which lie within the two beats. Lane 1 cuts a window of beat - 1 bytes at its header from the two beats. Lane ``j`` finds its header (``j`` - 1) strides into that window and cuts its own window of (beat - 1) / ``j`` bytes, rounded up, from there. Each field is then cut from the lane's window at the field's offset. Every byte shifter takes its top address bit first and keeps the top bytes of each stage, because a byte beyond the source is never used.

Keys and output
~~~~~~~~~~~~~~~

The group register holds each lane's eight field windows and trace indexes. In the next cycle the key select of each lane puts every field in key byte order, applies the order-preserving map and masks the bytes past the field size. It then shifts each field to its key position and ORs the fields together. Field ``f`` starts at key byte ``f`` or later and at most 7 bytes later per field before it, so its shifter only covers that range. The key goes straight into the output queue of three groups, which has one queue per lane beside the control queue. The span assembler starts a group only when the queue and the group register hold fewer than three groups between them, so nothing stalls inside the unit, and a sink that is always ready takes ``lanes`` records per cycle.

Groups of a killed slot, stale and dead entries (Kills) and end tokens leave the queue head without a handshake. The record count and the index checksum are accumulated at the queue head. At a job's last group the lane sums are added in log2(``lanes``) register stages and the report is sent, unless the slot is being killed or its bus error has been reported.

A bus error is reported as soon as the error beat arrives. The tagger registers the beat at the edge that takes it, the slot is marked failed at the next edge, and the BUS_ERROR report, with a count and checksum of zero, leaves one cycle later. A job end that takes the report port in the same cycle goes first, and errors of several slots leave lowest slot first. The request generator issues no burst of a failed job, and the span assembler drops the job's beats up to its marker and closes the job there, and the slot's quiet after the kill waits for its bursts in flight as for an abort (Kills). A report not yet sent is cleared from the kill's cycle until the quiet, so an error beat of a killed slot sends no report, and the failed mark is cleared at the quiet.

.. list-table::
   :header-rows: 1

   * - Store
     - Bits at the default
     - Held in
   * - read data buffer, 128 beats with their tags
     - 66,432
     - register-file macros (48 ``fakeregfile_32x46``)
   * - burst queue, 128 entries
     - 768
     - flops
   * - two newest beats
     - 1,024
     - flops
   * - held fields of lane 0
     - 512
     - flops
   * - group register, four lanes of eight 8-byte windows and an index
     - 2,176
     - flops
   * - output queue, three groups of four 40-byte keys and indexes
     - 4,224
     - flops
   * - kill state: burst counters, dead flags, queued and stale entry counts
     - 54
     - flops

At the default, ``make syn-unit-synth-rh_extract`` gives 182,626 cells, 13,975 flops and the 48 macros on 752d9bf, with +294.8 ps of setup slack at 400 MHz at the slow corner before placement. The span assembler takes 78,711 cells and each of the four key selects about 12,100. The kill state was added later and has not been re-measured. The unit's target is 150,000 cells.

Kills
~~~~~

Let k be the cycle in which the kill is on the port. A killed slot is held only by:

- the request generator, while the slot's command is in setup, waits to be handed on or issues bursts;
- the slot's read bursts that have been issued and not yet answered;
- an end token of the slot in the report stages.

A counter per slot counts the bursts. It rises when a burst is issued and falls when the tagger registers the last beat of a data burst of the slot. The read data buffer bounds the bursts in flight by its beats, and at ``lanes`` 2 it can hold 256 one-beat bursts, so the counter has log2(beats + 1) bits, rounded up (9 at ``lanes`` 2, 8 at ``lanes`` 4 and 7 at ``lanes`` 8).

The request generator issues no burst of the slot from k + 1. A setup or a job not yet handed on is dropped at k + 1, and a job that is issuing moves to its marker, so the generator stops holding the slot by k + 2. A request already presented stays up until it is taken and is counted until its burst is answered. An end token of the slot that is in the log2(``lanes``) + 1 report stages at k or later holds the slot until it leaves them, and its report is suppressed. An entry of the slot that leaves the queue head from k + 1 never enters them.

Beats, a queued job, groups and tokens of the slot that sit behind another job's work do not hold the slot. The read data buffer can hold 8 KiB of the previous job's headers ahead of the killed job's beats, which at an ``hdr_stride`` of 1 is 8,192 records, and ``rh_rungen`` takes about one record per cycle. The quiet therefore comes in the latest of these cycles:

- k + 1;
- the cycle in which the request generator stops holding the slot, by k + 2;
- the second cycle after the last read beat of the slot arrives;
- the cycle after a token of the slot leaves the report stages, by k + log2(``lanes``) + 2.

Each other slot reported first adds one cycle, three at most. The slot's failed mark is cleared at the quiet.

From k + 1 no entry of the slot is presented to ``rh_rungen``. State of the killed job that is still in the unit at its quiet is marked dead or stale, so that a later job in the reused slot never receives it:

- The entry of the job queue carries a dead flag. It is set when the entry is pushed while its slot is being killed and in every cycle in which its slot is being killed, the kill's cycle included. At activation the span assembler takes that flag ORed with the kill of the incoming job's slot in that cycle, and it sets its own flag in every cycle in which the active job's slot is being killed. Neither flag is cleared at the quiet.
- A dead job consumes its beats in order up to its marker or its last beat, so the next job starts on its own first beat, but it emits no group. Its end token is marked dead. The token closes the record count at the queue head like any last entry and never enters the report stages.
- Each slot keeps a count of its entries in the output queue that are not dead. At the quiet the slot's stale count is set to that count as it stands after the cycle's push and pop, stale entries left by an earlier kill of the slot included. An entry of the slot that is not dead and leaves the head while the stale count is above zero is dropped and lowers the count. A group emitted by k enters the output queue by the end of k + 1, the earliest quiet cycle, so the count includes it. Because the queue keeps order, stale entries come before every entry of the next job in the slot.

Entries of a killed slot (from k + 1), stale and dead entries and tokens leave the queue head without a handshake.

The marker of a killed job needs a free beat of the read data buffer, and that can wait for earlier beats to be consumed. The quiet does not wait for the marker, but the request generator takes no next command until it has pushed it.

Run generation
--------------

``rh_rungen`` cuts the key stream into runs of the planned length and sorts each run on (key, trace index). Key beats enter through a two-entry queue. The group assembly holds the records of a group that has not closed, and the beat that closes a group goes to the sort network together with them. Each beat is rotated by the number of records already held, so that group position ``p`` always takes slot ``p`` mod ``lanes`` of the rotated beat and neither the assembly nor the group sent to the network selects among lanes. A 16-record odd-even merge sort network takes a group every ``words`` cycles at most, where ``words`` is the record width in 64-bit words (6 at ``max_key`` 40), and closes a partial last group with pads that never reach memory. The sorted 16-record blocks stream through a cascade of five two-way merge stages into one of two 64 KiB halves, which then receives a run as at most eight sorted blocks. A single eight-way pass drains a full half to the run writer while the next run fills the other half. Every stage after the sort network moves one record per cycle, and the fill never waits for the drain except when both halves hold runs.

Each group from the sort network is one 16-record block. Two group registers in ``rh_rungen_cut`` take the network's output, and the older is cut into single records, each marked when it ends its block or its run. Two credits cover the network and the registers. The credit loop is 13 cycles: the credit returns a cycle after the cut takes a group's last record, the waiting group enters the network in that cycle, and its first record reaches the cut 12 cycles later at ``max_key`` 40. The other register is cut in the meantime, so the cut never waits as long as that register holds at least 12 records. A shorter group ahead, the last group of a job or a closing group of k records after a kill, leaves the cut idle for up to 12 - k cycles. Only the beat that closes a group needs a credit, so the next group is already assembled when a credit returns and the network's latency does not slow a key stream that arrives at the cut's rate.

The network is word-serial. A serializer takes the group in one cycle and then feeds the first level one 64-bit word of every record per cycle, most significant word first, with the record zero-extended at the top. Each of the 63 compare-exchange cells keeps two flags for the group that passes through it (decided and swapped). While every earlier word of its pair was equal, a cell passes the smaller word down and the larger up, which is the right order for those words whatever follows. From the first word that differs it routes every later word of the pair the same way. A register follows every second level, so a path holds two 64-bit compares and their word selects. The last word of a group leaves ``words`` + 5 cycles after the group enters, and each group register shifts in the words of all 16 records as they arrive. The front sends a group only while the serializer is free or shifting out its last word, so a key beat that would close a group waits until then. A group every 6 cycles is well above the cut's one every 16 cycles.

The word-serial form was chosen for its size. It holds 11,462 flops at ``max_key`` 40: the serializer (16 records of 384 bits, 6,144), five level registers of 16 words (5,120), two flags per cell and the control bits that travel with each word. A full-width network that splits each 353-bit compare over two cycles holds the group at every level, 62,128 bits in eleven registers, with 63 comparators of 353 bits. Registered only every second level, it would still hold six group registers (33,888 bits) and the same comparators.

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

The pair merger keeps a window of four records per side and, like the merge nodes of the tree, compares 64-bit slices one cycle ahead for the pairs of heads that can be current in the next cycle (both heads, A's next head against B's head, A's head against B's next head). A side's next head is its second record or, while the side holds at most one, the record arriving from the store's read data, so a side that holds a single record still pops every cycle. The drain's merge nodes do the same, and both use one window module (``rh_rungen_window``) that holds the two windows and their flags. A record stays in the entry where it was written, and one-hot head and tail pointers per side pick the head, the second record and the entry to write, so a pop moves a pointer and no record. The loop holds only the combine of those flags, the pop and the pointer step. Once one side has given its last record of the pair, the other side pops without a compare. The flags for the next pair are the ones already computed, because the side that finished first already shows the next pair's head. No cycle is spent between pairs or between runs.

A stage takes its input through a skid register of one item (358 bits at ``max_key`` 40: the record, its tag and both end flags). The ready toward the stage before, or toward the group cut at stage 0, is that register's empty flag, so it comes straight from a flop and neither the tag's size code nor the room of the stores reaches the pair merger of the stage before within the cycle. An item that finds room in its store is written in the cycle in which it arrives. An item that finds none is parked in the register, the ready falls in the next cycle, and the parked item is written ahead of any other as soon as its store has room. The register therefore adds no latency and no lost cycle, and a stage still takes one record per cycle. A parked item is one that the stage before would otherwise have held in its output register, so the stage needs the drain no more than before.

Halves and the drain
~~~~~~~~~~~~~~~~~~~~

A half is claimed by the first record of a run that leaves the cascade, provided it is free, and that record is written in the same cycle. The fill writes the run's records in order and notes where each of its blocks starts. When the run's last record is written the half is full. A half is only filled or only drained at a time, so each half is a one-port RAM behind ``rh_ram_1p``. Eight leaves read their blocks through the half's port, one record per cycle in round robin among leaves with room in their four-entry queues. The grant is registered, and the read reaches the half one cycle later from a copy of the granule address kept per half, so the arbiter drives no macro address. A leaf counts its reads in flight against the room in its queue. A leaf whose block is exhausted queues its end marker without a read once its reads in flight have arrived, so an empty leaf costs no read cycle. A tree of seven merge nodes (two four-way trees and a root) delivers the run to the run writer.

Once the next run's half is full it becomes the leaves' target, and each leaf moves to its block there in the cycle in which it queues the end marker of its previous run. The next run's first records thus enter the tree while the last leaves still finish the previous run. A half is free again once every leaf has queued its end marker for it. The root keeps its own copy of the run's settings and is at most one run behind the newest target, so a new target is taken only after every leaf has moved to the current one and the root has started on the run before it.

Kills in ``rh_rungen``
~~~~~~~~~~~~~~~~~~~~~~

Let k be the cycle in which ``kill_valid_i`` names a slot. The kill port is registered, and the unit acts on the kill from k + 1, so no input port reaches the halves or the sort network through logic. Three outputs look at the port itself to keep cycle k clean: the run writer presents no new write request and no report for the slot, the quiet of the slot is held back, and a key beat of the slot is taken and dropped. From k + 1 until the quiet a key beat of the slot is also taken at once and dropped, so the key stream can stop. ``rh_extract`` presents no key beat of a slot after the cycle of its kill, so every beat of the slot that arrives later belongs to a job that starts after the completion.

The killed job's state is dropped where it stands. State that waits behind another job's work is marked dead and no longer holds the slot, so the quiet never waits for an older job's run or key stream.

.. list-table::
   :header-rows: 1

   * - State of the slot at the kill
     - How it is dropped
     - Holds the quiet
   * - key beats and commands in the input queues
     - counted dead at the end of k + 1, and dropped when they reach the queue head
     - until k + 2
   * - group being assembled
     - dropped in k + 1, and a run already started is closed with a pad group
     - no
   * - groups in the sort network, the group registers and the cascade
     - dropped at the half fill, because their run tags are dead
     - no
   * - half being filled, or full and waiting
     - freed at the end of k + 1
     - until k + 2
   * - half being drained
     - dead from k + 1, and freed once its leaves have queued their end markers
     - no
   * - run at the drain root, current or next
     - dead from k + 1, and its records and end marker discarded at the root
     - no
   * - record in the drain's output register
     - dropped by the run writer in k + 1
     - until k + 2
   * - open run in the run writer
     - closed in k + 1, and its partial burst queued as not presented
     - as its burst
   * - bursts not yet presented
     - dropped at the head of the burst queue, and their data drained without W beats
     - until their data is drained
   * - bursts presented in cycle k or earlier
     - written, and the request stays up until it is taken
     - until their responses arrive

The key input queue and the command queue each keep two counts per slot, one of live and one of dead entries. In every cycle in which the slot is being killed, all of its queued entries count as dead, including one that enters in that cycle. Dead entries of a slot are therefore always older than its live entries. The head entry is dead when its slot is being killed or when the dead count of its slot is not zero. The first of these covers k + 1, before the counts have moved. A dead head leaves the queue at once without being used, also after the quiet, so neither a command nor a key beat of the killed job is ever taken for the next job of the slot. Only live entries hold the slot.

The tag table marks every entry of the slot dead, and the mark stays until the tag is taken again. A tag is released only when its run's last record reaches the half fill, so no record of a dead run is left in flight when its tag is reused. Inside the sort network and the cascade the records flow on as a dead run, and the half fill drops them and releases the entry with the last one, independently of the halves. If the front has already sent a group of the killed run and not its last, it closes the run with one group holding a single pad record marked as the end of the run, so every stage sees the run end. No closing group follows a run whose last group has been sent. The closing group is sent when a credit is free, ahead of the next job's first group.

A half that the leaves are reading is freed only by the leaves, as in normal operation. Its leaves stop reading one cycle after the kill through a kill register per leaf and queue their end markers when their queues have room. A leaf that moves to the next half loads its kill register from that half, so the kill of the run it leaves never ends its block of the next job's run unread, and the leaves never start on a half whose slot is being killed in that cycle. A leaf queue can hold the older job's records and end marker ahead of the killed run's records, and a merge node passes an end marker only once both of its sides show one, so the end markers of the killed run can wait until the older job's run has drained through the root. A draining half is therefore dead while its slot is being killed or while its dead flag is set, and the flag registers that value in every cycle, so the half stays dead after the quiet. The flag acts only while the half is being drained and is cleared when the half is freed. A dead half keeps its leaves stopped, is freed when their end markers are queued, and holds nothing. A half that the next job claims in the cycle after it is freed is filled as a live half. The root keeps a dead flag for its current run and one for its next run in the same way, each set while the run's slot is being killed and cleared when a run is taken. When the root moves from its current run to its next run, the current flag takes the next run's value, a kill in that cycle included, so a run that moves to the root in k + 1 is dead from k + 1 on. The root discards the records and the end marker of a dead run, and a dead run holds nothing. The next job's run waits for a free half as it does behind any run.

The run writer keeps its bursts in request order in a burst buffer of 2 KiB, and it does not mark them dead. After the quiet the slot is no longer dropped, so a burst of the killed job left at the head of the burst queue would be presented as a write of a completed job. Marking would therefore need live and dead counts in the burst queue and the token queue and a dead share of the pending count. It is not done, because the wait of the killed job's bursts behind the older jobs' last bursts is bounded. The bound assumes AWREADY and WREADY high and every write response within 70 cycles of its last W beat, and it rests on three limits:

- Every burst ahead of the killed job's data has a beat in the buffer, and every run except a job's last holds at least 256 bytes, so at most 2 KiB of older jobs' data in at most 11 bursts are ahead.
- The grant queue and the write order queue of the write multiplexer hold eight bursts each. At most 16 granted bursts are ahead on the W channel at the kill, and a burst granted to the run writer has at most 15 bursts of other clients ahead of it. Between two grants of the run writer each other client is granted at most once, for up to 1 KiB (one beat for ``rh_host``).
- The run writer's tag is its slot, so the multiplexer grants a burst of a new slot only once every burst of the previous slot is answered. This round trip, from the last W beat of one slot to the first W beat of the next, takes at most 80 cycles: one cycle to the port, 70 for the response, one each for the response register and the open count, three for grants of other clients and four from the grant through the window guard and the order queue.

The bursts of one job are contiguous, and at most three other slots are in flight. With b the beats of 1 KiB, the wait of a killed job that has no presented burst holds at most two changes of slot, so the W channel carries at most the 16 bursts queued at the kill, 15 after each change, 2b + 1 beats of other clients for each of the 11 bursts and the 2 KiB of the buffer. That is 70b + 11 transfers and two round trips. A burst of the killed job presented in cycle k or earlier is written and answered. Everything ahead of it has then been taken by the multiplexer, into its two-entry client buffer or granted, so its wait holds at most three changes of slot, the last into the killed slot, and its own response. That is 16b, 15b after each change and the 2 KiB, 63b transfers and four round trips.

.. list-table::
   :header-rows: 1

   * - ``lanes``
     - Beats of 1 KiB
     - Wait from k without a presented burst
     - Wait from k with a presented burst
   * - 2
     - 32
     - 2,251 + 160 = 2,411 cycles
     - 2,016 + 320 = 2,336 cycles
   * - 4
     - 16
     - 1,131 + 160 = 1,291 cycles
     - 1,008 + 320 = 1,328 cycles
   * - 8
     - 8
     - 571 + 160 = 731 cycles
     - 504 + 320 = 824 cycles

The figures are worked from the RTL of the write multiplexer and are not measured at the top level. They are worst cases that need the other three clients to keep both queues full at every grant of the run writer. Even at ``lanes`` 2 they leave more than 1,600 of the 4,096 cycles of the abort rule for the kill, the completion and its write.

The quiet comes in the first cycle from k + 2 in which the slot has no live command or key beat queued, no half that is being filled, full or draining and not dead, no live run at the root, no record in the drain's output register and nothing in the run writer (an open run, queued bursts, bursts in flight or a report). Each other slot reported quiet first delays it by one cycle, three at most. A killed job with nothing in the run writer is therefore quiet by k + 5, however far behind another job's command, key beats or run it waits. With bursts in the run writer it is quiet within five cycles of the end of the wait above. ``rh_quiet_track`` keeps the killed slots and picks the quiet.

The run writer counts the bursts of each slot that are in flight. It reports a job as OK once the job's last burst has been taken and every response of the slot has arrived. An error response (SLVERR or DECERR) marks the slot failed at the next clock edge, and the BUS_ERROR report, carrying the first error response in its detail, leaves one cycle later, whatever is still queued or in flight for the slot. Reports leave one per cycle, lowest slot first, so a report of a lower slot that is ready at the same time delays it by a cycle. From the cycle after the error response the writer presents no new request of a failed slot and drops its bursts that are not yet presented, as for a killed slot. A failed slot sends no further report, and later error responses do not change its report. The mark is cleared in every cycle in which the slot is killed, from the cycle after the kill until the quiet, and no report of the slot leaves from the kill's cycle on. An error response of a killed slot therefore sends no report and leaves no mark for the next job in the slot. The kill that follows a report drains the slot as for an abort.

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
     - 1,536 at a group every 6 cycles
     - 11 cycles to the last word, after one cycle in the input queue
     - 63 of 64 bits, one word per cycle each
   * - group cut
     - 4,096
     - 1 cycle
     - none
   * - cascade stage ``k``
     - 4,096
     - the first block of a pair (16 x 2^k records at 16 bytes) and about 5 cycles
     - 3 per stage (both heads and each side's next head against the other head), 15 in all, in 64-bit slices
   * - half fill
     - 4,096
     - none
     - none
   * - drain
     - 4,096 and the root's end marker
     - after the whole run is in the half
     - 21 in seven nodes, in 64-bit slices
   * - run writer
     - 4,096 (1,024 beats, 64 bursts)
     - one 1 KiB burst
     - none

The fill of run ``r`` + 1 overlaps the drain of run ``r``. A half changes hands twice per run (drain to fill and fill to drain), and each handover costs a cycle or two, so a run completes every 4,096 cycles plus those handovers and any bubble of the cascade or the drain, just under one record per cycle. Reaching one record per cycle or more would need stages that retire two records per cycle in the cascade, the half ports and the drain. The cascade holds about 500 records before the first reaches a half, and the first fill is not overlapped, so from the first key to the last write of ``N`` runs the rate is at most ``N`` / (``N`` + 1), 0.89 for eight runs. ``make test-rungen`` measures 0.870 for eight runs of 16-byte records. At 32 and 48 bytes a run has 2,048 and 1,024 records and the same bounds hold, above the 0.80 records per cycle that extraction delivers at a 240-byte header stride. ``make test-rungen`` prints, for each record size, the rate over eight runs from the first key and the steady-state rate between the first and the last run completion, and checks the steady-state rate. It also measures runs of 16 and 32 records of 32 and 48 bytes, where the handovers recur every few dozen cycles.

The halves are one-port RAM macros, and the stores of stages 3 and 4 are register-file macros (a 32 x 128-bit bank of stage 3 takes three ``fakeregfile_32x46``). The stores of stages 0 to 2 (3.5 KiB) are flops, because their banks of 512 to 2,048 bits fit no macro within 1.25 times their bits. The banks of those stages are rows of flops in ``rh_rungen_bank``, which keeps the registered read of ``rh_ram_1r1w``. Records are also held in registers. The bank rows, the window entries, the group registers, the group assembly and the queues of run generation are written through ``rh_gated_reg``, whose clock gate takes the place of a hold multiplexer on every bit. Window entries and queue entries are read through their pointers, and no register is searched. At ``max_key`` 40 a record is 353 bits, and 354 bits in the cascade and the drain, which carry a block end or an end marker beside it.

.. list-table::
   :header-rows: 1

   * - Registers
     - Records
     - Bits at the default
   * - key input queue
     - two beats of four keys
     - 2,830
   * - group assembly
     - 16
     - 5,648
   * - sort network, serializer, five word levels and cell flags
     - 16 records and 80 words
     - 11,462
   * - group registers
     - 32
     - 11,296
   * - cut and drain output registers
     - 2
     - 706
   * - cascade windows and output registers
     - 45
     - 15,930
   * - cascade input skid registers
     - 5
     - 1,790
   * - drain leaf queues, windows and output registers
     - 95
     - 33,630
   * - run writer accumulator
     - ten 16-byte granules
     - 1,280
   * - cascade stores of stages 0 to 2
     - 3.5 KiB
     - 28,672

The cascade stores and the drain take the largest shares. Smaller windows lose rate in ``make test-rungen``, each compared with four records per side on the same version of the unit. Three records per side in the cascade stages give 0.984 in the steady state of 4,096-record runs of 16-byte records against 0.995, and two per side in the drain nodes as well give 0.82 for 16-record runs against 0.84. Three per side in the six nodes of the four-way trees alone, and four in the root, give 0.989 for 48-byte runs against 0.992, and three-entry leaf queues give 0.67 for 16-record runs against 0.84. The writer's burst and token queues and the command queue add about 2,400 bits, and the read registers of the flop stores 3,072 bits. The run writer's burst buffer holds two 1 KiB bursts with their strobes (18,432 bits) in register-file macros, and its three-beat output stage adds 1,728 bits of flops.

Write backpressure stops the drain, then the fill once both halves hold runs, then the cascade and the key stream. The cascade never needs the drain to make room for a record that is already inside it, so it cannot deadlock against the halves.

Merge phase
-----------

``rh_fetch`` gives each run of a group one leaf, one stream buffer and one AXI ID. As soon as a leaf has issued the last burst of its current run it may start the same leaf's run of the next group, behind an end marker. Records are decoded as their beats arrive: the prefix goes into the leaf's record queue and the whole record stays in the stream buffer. A read beat is registered once for all leaves, because only one leaf takes a beat in any cycle. The leaf that owns its AXI ID writes it into its word banks from that register. One decode in ``rh_fetch`` serves every leaf: it takes the register and the receive state of the beat's leaf, and gives that leaf its next receive state and its record queue writes. The receive state shows whether the beat's burst is the last of its run, and the decode combines that with the last flag of the registered beat, so the flag reaches the decode without passing through a leaf. The writes pass through one register stage shared by all leaves, so a row of prefixes can be read one cycle after it is complete. A run closes on the last beat of its last burst, which it fills up to a tail worked out from its record count when the run is queued, so the leaf keeps no count of remaining records. The leaf emits blocks of ``lanes`` records straight from the read data of its record queue (Leaves). It closes a run that is not a multiple of ``lanes`` with pad records, as in the padded frames scheme ("Padded Frames: A Novel Algorithm for Stable Scheduling in Load-Balanced Switches", IEEE/ACM Transactions on Networking, 2008, Section IV). Only the idea of closing a short frame with flagged filler is taken from it.

The refill scheduler picks, among leaves with data left and room for a burst, the one whose last received record has the smallest prefix. The tree consumes keys in ascending order, so this prefix forecasts when the buffer will drain, and the rule is earliest deadline first ("An Efficient Packet Scheduling Algorithm With Deadline Guarantees for Input-Queued Switches", IEEE/ACM Transactions on Networking, 2007, Section I, where EDF is the baseline). Only the earliest-deadline-first rule is taken from it. A leaf that has received nothing for its run goes first, and ties rotate round robin. Each leaf registers its offer of a burst, and ``rh_fetch`` issues the picked leaf's offer and then waits for the scheduler pipeline and one more cycle, in which the leaf applies the issue, so the next pick already sees it.

Each merge node keeps a window of the next ``lanes`` records of each input. Its one-cycle select compares window A's record i with window B's record ``lanes`` - 1 - i, counts the records that A contributes (k), and advances A by k and B by ``lanes`` - k. Both windows then enter a ``lanes`` + ``lanes`` odd-even merge network that is pipelined outside the loop, and the lower ``lanes`` records go up to the parent's input FIFO.

When the key is longer than 8 bytes and prefixes tie, the node settles its order through ``rh_tiebreak`` as described under Tie path below.

``rh_write`` reads the whole record of each real root record through the write granule ports of ``rh_fetch``, joins it, frees its buffer entries in run order with slot and sequence, and packs records (intermediate pass) or 4-byte indexes (final pass) into bursts. It raises AWVALID only with the whole burst buffered, keeps up to 16 bursts outstanding, and opens each group with a short burst.

A root block passes through a request stage, two wait stages and the join stage, and holds one of four block entries from the cycle it is taken until it leaves the join stage. The join stage reads its block's entry, and in a final pass it also drives the check port to ``rh_check`` directly. The block is offered to ``rh_check`` before or with its write step, and the step waits until the offer is taken. The ready of the check port therefore reaches the request stage in the same cycle, but it reaches no output of the unit.

The root port has a skid register of one block. ``root_ready_o`` is the inverse of its valid flag, so it comes from a flop. A block that arrives while the request stage can neither take nor drop it is placed in the skid register, and the request stage serves the skid register ahead of the port. The skid register is therefore empty again one cycle after a stall ends, while the request stage goes on taking a block in every cycle in which the stages ahead of it move, so the rate at the root is kept. A block that is taken at once sees no added latency, and a block that waits in the skid register is taken in the cycle after the port would have taken it. The register holds ``lanes`` tree records with the slot, the end flag and the valid flag (324 flops at the default, 164 at ``lanes`` 2). A block in the skid register holds its slot for the quiet, and a block of a slot that is being dropped leaves it in the next cycle.

The frees of a block, ``free_valid_o`` and ``free_o``, leave from a register one cycle after the block's first write step (18 flops per lane). A pending free holds its slot for the quiet. The write granule reads are presented against a registered credit. In every cycle ``rh_write`` keeps the ``granule_credit_i`` of each port and whether it presented a read on it, and it presents a read only while that credit less that read is not zero. The port's credit can fall by at most the one read presented in the cycle before, so the registered figure never exceeds it. At ``lanes`` 2 and 4 the credit stays at 2 and a read is presented on every port in every cycle as before. At ``lanes`` 8 a credit returned by the port is seen one cycle later.

Leaves
~~~~~~

A leaf keeps two descriptors of the runs it is to read, written in place through ``rh_gated_reg`` with the older one leading, and a ring of run entries. A run entry holds the slot, the group, the record size, the tail of the record count and an empty flag, written when the run starts, and ``end_seq``, ``end_lane`` and ``rq_end``, written when it closes. Each of the two groups of fields is written through ``rh_gated_reg``. A run starts at the first granule of a beat, so the tail of its last beat is (count x granules per record) mod ``lanes`` granules, or the whole beat when that is zero. The issue of a burst is applied in the cycle after it, before any of its beats can arrive, so the last burst is counted and marked by the time its last beat is decoded. A simulation check in ``rh_fetch_leaf`` keeps the descriptor's count and compares it with the records taken when the run closes.

The record queue is one ``rh_ram_1r1w`` per lane, and a block is presented to the leaf node straight from its read data. The leaf reads a row in the cycle before its block appears at the output, and it reads the row again in every cycle in which the node refuses the block, because a register file need not keep its read data in a cycle without a read (the platform's model of the macro loses it). No further output stage is needed. ``leaf_ready_o`` of ``rh_mtree`` is the registered ready of the leaf node's input FIFO, set when the FIFO will not be full in the next cycle, so the leaf knows at the start of a cycle whether the block on its output leaves, and the only block between the record queue and the node is the one on the output. Its control is held in the registers below, all of them reset.

.. list-table::
   :header-rows: 1

   * - Register
     - Width at the default
     - Meaning
   * - ``block_valid_q``
     - 1
     - A block is on the output.
   * - ``block_end_q``
     - 1
     - The block is an end marker.
   * - ``block_slot_q``
     - 2
     - Slot of the block's run.
   * - ``block_pad_q``
     - ``lanes``
     - Lanes of the block that are pad records.
   * - ``block_row_q``
     - 6
     - Queue row of a data block.

Lane l of a data block carries the pad flag, the leaf index as run id, and the prefix and sequence of lane l of the queue's read data, with prefix and sequence forced to zero for a pad. An end marker carries all-zero records.

Every cycle the leaf works out whether its output is free and takes at most one action for the run entry at its output pointer.

.. list-table::
   :header-rows: 1

   * - Term
     - Condition
   * - leaves
     - ``block_valid_q``, and either ``leaf_ready_i`` or the block's slot is killed (``killed_q``)
   * - stays
     - ``block_valid_q`` and the block does not leave
   * - free
     - ``block_valid_q`` is clear, or the block leaves
   * - read
     - free, the entry is valid, not dead and not empty, the run has rows left (it is not closed with the read pointer at ``rq_end``), and the read pointer has not reached the committed row
   * - end push
     - free, the entry is valid and not dead, and it is empty or closed with every row read
   * - skip
     - the entry is dead and closed, whatever the output holds

.. list-table::
   :header-rows: 1

   * - Action
     - Queue read
     - Output registers
   * - read
     - every lane at the read pointer, which then advances
     - ``block_valid_q`` set, ``block_end_q`` cleared, ``block_slot_q`` from the entry, ``block_pad_q`` set for the lanes at or above ``end_lane`` in the row before ``rq_end`` when ``end_lane`` is not zero, ``block_row_q`` from the read pointer
   * - end push
     - none
     - ``block_valid_q`` and ``block_end_q`` set, ``block_slot_q`` from the entry, ``block_pad_q`` cleared, and the output pointer of the run ring advances
   * - skip
     - none
     - unchanged, the read pointer moves to the entry's ``rq_end`` and the output pointer advances
   * - data block stays
     - every lane at ``block_row_q``
     - unchanged
   * - block leaves, nothing loaded
     - none
     - ``block_valid_q`` cleared

A read and an end push never meet in one cycle, because one needs rows left and the other none. The output therefore holds at most one block, and a block of a live slot never changes while it is refused. The read address is ``block_row_q`` while a data block stays and the read pointer otherwise, so ``leaf_ready_i`` reaches the read address and enables of the queue through a few gates. The committed row is delayed as the queue writes are, so a row is read at the earliest in the cycle after it is written, and its block is on the output in the cycle after the read.

A block of a killed slot leaves in the first cycle in which ``killed_q`` shows its slot, without being offered, so it needs no dead mark that outlives the kill. The run entry is dead from that cycle as well, and no further row of it is read. The entry at the output pointer is always the run of the block on the output, because an end marker is pushed only once the last row of its run has left the output. The output holds the slot of its block while ``block_valid_q`` is set and the slot is not killed. A leaf is starved when its read pointer is at the committed row of the receive side, no block is on its output and no burst of it is in flight, and a starved leaf is urgent for the refill scheduler.

The row on the output is never written while its block is there. None of its records has reached ``rh_write``, so its first beat is still in the stream buffer, and the unread rows, the row on the output and the row being filled start in distinct beats of the buffer, of which there are as many as the queue has rows. Assertions in ``rh_fetch_leaf_output`` check that no queue write reaches the row of a data block on the output and that a refused block of a live slot does not change. An assertion in ``rh_fetch_leaf`` checks that the queue never overruns its unread rows.

The longest path of the leaves runs from a leaf's ring pointers through its receive state, the ``fan_in``:1 state select and the shared decode to the receive registers of every leaf. It spans all leaves, so it is the path of the unit most exposed to wire delay after placement.

Kills in ``rh_fetch``
~~~~~~~~~~~~~~~~~~~~~

``rh_fetch`` keeps up to four group commands in its group table in command order. An entry counts the group's bursts in flight and notes each leaf that has issued its run of the group. The group at the head retires once every leaf has issued its run and every burst has been answered, and it reports OK as it retires.

A read error (SLVERR or DECERR) is reported as soon as its beat arrives, wherever its group sits in the table. The first error beat of a group that is not killed loads a report register, and the report (BUS_ERROR, unit 3 and the beat's response) leaves it in the next cycle, which is the second cycle after the beat was on ``rd_rsp_valid_i``. The error report takes the report port ahead of the head's OK report, and the head neither reports nor retires while the report register holds an error report. The load also marks the slot failed until its kill, which always follows the report. The mark comes from the group entry, never from the beat's ID. From the cycle after the load no leaf of a failed slot takes part in the pick and no offer of it is issued, so no read request of the job is first presented later than the second cycle after the error beat. A group whose error has been reported gives no second report. It retires silently at the head once its runs are issued and its bursts answered, or as a killed group if the kill comes first. ``rh_jobseq`` kills the job on the error report (Errors and abort), so a group behind a slow group, or a group whose runs still have many bursts to issue, ends its job without waiting for them.

From the cycle of a kill no leaf offers a burst of the slot, although an offer registered in the cycle before can still be issued in it. A leaf's eligibility for the pick looks only at its registered kill flags, so it still shows a run of the slot in the kill's cycle. From the next cycle the run's own kill mark withholds the leaf's registered offer, so a pick made from that stale eligibility finds no offer and issues nothing. The dispatcher drops the slot's command, each leaf drops its queued descriptors of the slot, the run being issued stops after the burst already taken, and a block of the slot on a leaf's output leaves without being offered. The kill does not wait for the slot's read bursts in flight. AXI keeps order only within one ID, so the memory can hold a burst behind any number of bursts of other IDs, and a quiet that waited for it would have no bound.

A leaf keeps its run entries, stream buffer and record queue in ring order, and it can hold the tail of an older job's run with the killed job's run behind its end marker. A killed run therefore stays in the ring and is freed in turn behind the older runs, but it is marked dead, and the mark stays set after the slot has been reused. The dead run keeps its burst count and the stream-buffer rows that its issued bursts reserved. Beats of its bursts still arrive, are written into those rows and are counted, but they are not decoded and write no record-queue row. The dead run closes in the cycle in which the last beat of its last burst arrives, or, when no burst of it is left, in the first cycle in which it is the oldest open run of the leaf and issues nothing more. Its rows are freed when it leaves the ring. A leaf's output holds one block at most, so a block of a killed slot leaves in the first cycle after the kill and needs no mark.

A killed group keeps its place in the group table and its burst count, and it retires without a report when it is at the head and its count is zero. Its table entry is therefore not given to a new command while a beat of it can still arrive, because a beat finds its group through the group number of its run. A read error on a late beat marks the killed group and is never reported, and neither is an error whose beat was on ``rd_rsp_valid_i`` in the cycle before the kill. The report of an error whose beat came two cycles before the kill still leaves in the kill's cycle. ``rh_jobseq`` ignores it, because the slot is already being killed, and the quiet of ``rh_fetch`` comes later, so the report always reaches ``rh_jobseq`` before the job completes.

The slot of a killed job is held in ``rh_fetch`` only by the items in the table below, each up to the cycle given, where k is the cycle in which ``kill_valid_i`` is asserted. A dead run holds its slot only while it is still being issued, and a killed group not at all, so bursts in flight never hold the slot. A read request that was presented before the kill stays presented until the read multiplexer takes it, as the request handshake requires, and holds the slot until then.

.. list-table::
   :header-rows: 1

   * - Item of the killed slot
     - Last cycle in which it holds the slot
   * - group in the group table
     - k
   * - block on a leaf's output
     - k
   * - command in the dispatcher (taken in cycle k at the latest)
     - k + 3
   * - descriptor in a leaf's queue
     - k + 1
   * - dead run that is not being issued
     - k + 1
   * - run being issued (its last burst issued in cycle k at the latest)
     - k + 2
   * - read request presented and not yet taken
     - the cycle in which the multiplexer takes it

``rh_fetch`` reports a killed slot quiet in the first cycle in which nothing holds it, no new kill of the slot arrives and no lower killed slot is ready, because one slot is reported per cycle. With its read requests taken when presented, a slot killed alone is reported quiet at most four cycles after its kill (cycle k + 4), whatever the memory does with the bursts in flight. Other slots reported quiet at about the same time can add one cycle each, three at most.

A request that the read multiplexer has taken still passes its client buffer, the window guard, the grant queue and the AR register before it is sent, and a request outside the slot's windows is answered locally only after every earlier burst of its client and slot. The multiplexer therefore counts, per slot, the requests it has taken and not yet sent on AR or answered locally, and ``rh_jobseq`` completes a killed job only once every unit is quiet and that count has been zero for a cycle (see Errors and abort). What ``rh_fetch`` adds to an abort therefore ends at the later of cycle k + 4 and the second cycle after the slot's last read request has left the multiplexer (sent on AR or answered locally), whatever the read latency. No AR of the job is sent after its completion, and its window fault, if one of its requests was refused, always arrives before the completion.

The read bursts of an aborted job can still be in flight when the job completes. They keep the read multiplexer busy, so STATUS bit 0 (idle) stays clear until they return, and a reset procedure that waits for idle also waits for them. Their data is dropped, and no request of the job is sent after the completion.

Late beats and slot reuse
^^^^^^^^^^^^^^^^^^^^^^^^^

A leaf issues a burst only when it has no burst in flight or its bursts in flight belong to the same slot, so all bursts in flight of one leaf carry one AXI ID (slot, client and leaf) and return in issue order. A read beat is taken by the oldest run of its leaf that is not closed. A new job in the killed slot can start a run in a leaf whose dead run still has bursts in flight, and issue at once. Its bursts return after those of the dead run, every late beat is therefore taken by the dead run, and the dead run closes in the cycle of its own last beat, so a beat of the new run that arrives in the next cycle already goes to the new run. The new run's records are exact, and no late beat lands in a live run. A new job in another slot issues in that leaf only once the dead run's bursts are answered.

The late bursts still count against the 32 bursts in flight of ``rh_fetch`` and against the leaf's reserved rows, and a dead run at the output of its leaf holds back the blocks of the runs behind it until it closes. Killed groups with bursts in flight can fill the group table after the completion, and group commands then wait for them. A burst held by the memory can therefore delay later jobs, but it never changes their data and never holds the quiet of the killed slot. A refused request waits in the shared grant queue only for the earlier bursts of its own client and slot, so a burst of another job never delays it. A held burst of the killed job itself still holds a refused request of that job behind it, and with it the grant queue, until the burst returns.

Granule reads
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``granule_req_valid_o``
     - out
     - ``lanes``
     - A read is presented on the port.
   * - ``granule_req_o``
     - out
     - ``lanes`` x ``granule_req_t`` (``rh_granule_req_t``)
     - The leaf, which is the record's run, and the granule of its stream buffer.
   * - ``granule_credit_i``
     - in
     - ``lanes`` x ``RhWordCreditW``
     - Free request-buffer entries of the port in ``rh_fetch``, from a register and exact for the current cycle.
   * - ``granule_rsp_valid_i``
     - in
     - ``lanes``
     - A granule is answered, in the order of the port's reads.
   * - ``granule_rsp_i``
     - in
     - ``lanes`` x 128
     - The granule, byte 0 in bits 7 to 0.

The granules of a block are numbered in record order over its real records, and the granules of one record in order, so granule n belongs to real record n div r and is its granule n mod r, for records of r granules (1, 2 or 3 for ``rec_code`` 0, 1 and 2). The first granule of a record is its ``seq``, and the later ones follow modulo the buffer. Granule n is read on port n mod ``lanes`` in read step n div ``lanes``. A constant table gives the record and granule of every n for the three record sizes, so no divide is formed on signals. Both passes read every granule of the record, because ``rh_check`` compares full keys. A block of c real records therefore takes ceil(c x r / ``lanes``) read steps, and a block of pads or an end marker takes none.

The reads of a step are loaded into a request register and presented from it. A read is presented only while the port's credit is not zero, and the next step is loaded only in a cycle in which every read of the register is presented. The first step of a block is loaded in the cycle in which the block is taken from the root, and the later steps from the request stage. A block leaves the request stage once its last step is loaded, and the next block is taken in that cycle, so a block takes one cycle per read step.

Each port keeps the tags of its reads in flight (block entry and read step) in a four-entry queue, which covers the two request-buffer entries of the port and the two cycles from the grant to the granule. An arriving granule is written into its entry at row step and column port, so each port writes only its own column and the entry is never cleared. Granules a record does not use keep stale bytes that no output reads. Each block entry counts its reads from their load to the arrival of their granule, and the join stage waits until its entry counts none, so no step, free or check entry of a block leaves before its last granule has arrived. At ``lanes`` 2 and 4 every read is granted when presented, and the last read of a block arrives before the block reaches the join stage, so the wait costs no cycle. At ``lanes`` 8 a read can wait in the port's buffer, and the join then waits for it. A block entry is taken again only after its block has left the join stage, and an assertion checks that it has no read outstanding then.

In the join stage real record i of the block holds granules i x r to i x r + r - 1 of its entry. An intermediate pass writes row k of the entry in its step k. The final pass and the check port take the records packed into the low lanes, so ``chk_mask_o`` marks lanes 0 to c - 1 and lane i carries real record i. Frees keep the lanes of the root block.

.. list-table::
   :header-rows: 1

   * - Record
     - Granules
     - Read rate at ``lanes`` 4, intermediate pass
     - Read rate at ``lanes`` 4, final pass
   * - 16 bytes
     - 1
     - 4.00
     - 4.00
   * - 32 bytes
     - 2
     - 2.00
     - 2.00
   * - 48 bytes
     - 3
     - 1.33
     - 1.33

The rates are records read per cycle, measured by ``fetch-run-write_l4`` (``make test-write``) over the middle 90 % of the granule reads of a group of full root blocks, with the write channel always ready. The intermediate pass then writes 64 bytes a cycle, the width of the bus.

The write reads of one leaf in one cycle belong to one run, and because a block is read in record order they are at most ``lanes`` consecutive granules, which the bank map places in different pairs (Word banks and read ports). At ``lanes`` 2 and 4 no write read is therefore refused, whatever the mix of runs, and the rates of the table hold exactly. At ``lanes`` 8 the eight granules of one cycle can span two rows of a bank and lose a cycle. Use case 1 needs 3.6 records per cycle of 16-byte records and gets 4.0, and the final pass of 32-byte records reads 2.0 records per cycle, above the 1.25 of the read budget at use case 2.

Group queue and kills
~~~~~~~~~~~~~~~~~~~~~

``rh_write`` keeps up to four group commands in a queue in command order and retires them in that order. A live group reports at the head of the queue once its end marker has been written as a step and every one of its bursts has been answered. ``kill_valid_i`` and ``kill_slot_i`` are registered on entry (three flops). Let k be the cycle in which the kill is on the port. In cycle k + 1 the registered kill marks every queued group of the slot, wherever it sits in the queue, and it already counts as the mark in that cycle. From k + 1 a killed group therefore takes no root block, loads no read step, starts no free, writes no step and sends no report. Reads already loaded into the request register are still presented, and the granules of a killed block's reads still arrive and are written into its entry, which the block gives up only once none of its reads is outstanding. Its open burst is closed, and its queued bursts are skipped when they reach the head of the address queue, with their beats discarded. A request that was already presented stays up until it is taken and its burst is completed. A killed group holds its slot only while one of its bursts is granted and not yet answered, while its request is presented or its burst is open, while its block in the join stage has offered a check entry that ``rh_check`` has not taken, and while a block entry of the slot has granule reads outstanding. Its queue entry stays until it reaches the head, so the order of the live groups does not change, but the entry holds nothing and does not wait for the groups ahead of it. The held flags are registered, and a killed group that holds nothing is reported quiet three cycles after the kill (k + 3). Since the kill is registered and the quiet is chosen from the registered held flags and the killed flags, no output of the unit depends on ``kill_valid_i`` or ``kill_slot_i`` through logic.

The tree can still deliver blocks of a killed slot after that quiet, from behind an older group, so ``rh_write`` drops the slot's root blocks until a group command of the slot is presented while the slot is neither killed nor failed. ``rh_jobseq`` presents each group command to ``rh_fetch`` and ``rh_write`` in the same cycle, and after a kill the next command of the slot comes only once the aborted job has been completed, so no block of a later group reaches the root before its command is shown.

Write responses carry the group in their tag. The first response of a live group that is not OKAY (SLVERR or DECERR) is kept in the group's entry, and in the next cycle the group reports BUS_ERROR, with unit 4 and that response in the detail, wherever it sits in the queue and whether or not its end marker has been written. The same clock edge marks the group's slot failed, and a failed slot is handled exactly as a killed one. Every queued group of the slot is marked killed at that edge, a command of the slot that arrives while the mark stands is queued as killed, and the slot's root blocks are dropped. From the cycle after the error response no new request of the slot is therefore presented, and a request already presented stays up until it is taken. ``rh_jobseq`` kills the slot on the report, the kill clears the failed mark, and the slot is then reported quiet under the rules above. A killed group never reports, so the failed group sends no second report, later error responses of the slot change nothing, and a group whose kill arrives no later than its error response never reports the error. An error report takes the report port ahead of the head of the queue. A head group that is ready to report waits there, without retiring, and reports in the first cycle without an error report. Error reports never queue, because one response arrives per cycle and each error is reported in the cycle after it, so the head waits exactly as many cycles as error reports are sent in a row.

PERF_RECORDS grows by the index entries that leave in W beats. Each burst of a final pass carries a flag to the data channel, and for every W beat of such a burst that the port takes ``rh_write`` puts the number of strobed 4-byte words on ``perf_records_o`` in the next cycle. The beats of the bursts that a kill skips, its closed open burst included, never leave and are not counted. A burst whose request was already presented at the kill is completed and counted.

Word banks and read ports
~~~~~~~~~~~~~~~~~~~~~~~~~

Each leaf keeps its 4 KiB stream buffer in eight word banks, each with one write port and one read port. Word w of the buffer, with granule g = w div 2 and half h = w mod 2, lies in entry e = w div 8 of bank 2 x (g mod 4) + (h xor (e mod 2)). A granule therefore stays in one bank pair (banks 2q and 2q + 1, q = g mod 4), and any four consecutive granules lie in four different pairs, so at ``lanes`` 2 and 4 the write granule reads of one cycle never collide. The swap of the two halves in odd entries spreads the same key word of consecutive records over at least four banks.

.. list-table::
   :header-rows: 1

   * - ``lanes``
     - Bank width x depth
     - Banks written by one beat
     - Macro per bank
     - Ratio
   * - 2
     - 64 x 64
     - 4
     - ``fakeregfile_64x64``
     - 1.000
   * - 4 (default)
     - 64 x 64
     - 8
     - ``fakeregfile_64x64``
     - 1.000
   * - 8
     - 128 x 32, entries e and e + 1 in one row
     - 8
     - ``fakeregfile_32x46``, 1 x 3
     - 1.078

At ``lanes`` 8 two reads of one bank conflict or share by row. The shared beat register of ``rh_fetch`` (Merge phase) holds a read beat with the leaf that owns its AXI ID and the buffer row it fills, and the beat is written into the banks of that leaf in the next cycle. The bank of each word of a beat depends only on the low bits of the row, so each bank takes its word through a small select driven by a table formed at elaboration.

.. list-table::
   :header-rows: 1

   * - Port
     - Number
     - Request
     - Response, two cycles after the grant
   * - engine word port
     - ``RhEngineWordPorts`` (32)
     - ``rh_word_req_t``: leaf, word address, root flag, tag
     - ``rh_word_rsp_t``: the word with byte 0 in bits 63 to 56, and the tag
   * - write granule port
     - ``lanes``
     - ``rh_granule_req_t``: leaf, granule
     - 16 bytes, byte 0 in bits 7 to 0

Inside each leaf four leaf word outputs (``RhLeafWordOutputs``) serve the engine ports. Output c serves the ports p with p mod 4 = c, its class, and reads any of the eight banks of its leaf. A leaf therefore gives up to four engine words and the write granules of its free bank pairs in one cycle. The word select has two levels, eight banks to each class output in the leaves and the 32 leaves to each engine port, 2,048 AND-OR inputs of 64 bits at the default. A select of each port straight from the 256 banks would take 8,192, and one output per bank pair in each leaf 4,352.

Engine word reads
^^^^^^^^^^^^^^^^^

An engine port writes its reads into a request buffer in ``rh_fetch`` (``rh_fetch_word_port``) with two entries for root reads (``RhWordRootEntries``) and three for the reads of other nodes (``RhWordPortEntries``). ``word_credit_o`` shows from a register whether a root entry is free and how many other entries are free, so a read written in cycle t is counted in the credit of cycle t + 1, and an entry whose grant the port sees in cycle t is free in the credit of cycle t + 1. A port must not write a read for which the credit shows no free entry. The banks are granted from the buffer entries, so the loop from a read to its grant stays inside ``rh_fetch`` and never runs through ``rh_tiebreak``.

The grant is a two-stage pipeline. A port presents one read from a register, every leaf decides its grants from those registers alone and registers them, and the port sees the grant in the next cycle. No path runs from an engine port through the leaves and back within one cycle.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Port
     - Leaf
   * - w
     - The engine writes read R into a free entry. If R is the read chosen for presentation, it is loaded into the present register at the same edge.
     -
   * - t (t >= w + 1)
     - The present register holds R, its leaf one-hot and its bank one-hot.
     - The leaf named by the one-hot decides. Its grants, bank rows (into the macros), column picks and granule picks are registered at the end of t.
   * - t + 1
     - The port sees the grant of R, the OR of the leaves' grant registers. A granted R leaves its entry, and a refused R waits. The present register holds another read, or R again.
     - The macros give the rows read, and leaf word output c takes its column pick.
   * - t + 2
     - The word and the tag of R are on the port.
     -

.. list-table::
   :header-rows: 1

   * - Register, per port
     - Width at the default
     - Meaning
   * - root entries
     - 2 x 26
     - The root's reads. The root credit is set while one of them is free.
   * - other entries
     - 3 x 26
     - Reads of other nodes. The credit counts their free entries.
   * - age order
     - 5 x 5
     - Which entry was written first.
   * - present register
     - valid, entry (5), ``again``, leaf one-hot (32), bank one-hot (8), word address (9), root, leaf index (5), tag (10)
     - The read presented to the leaves in this cycle and the entry it came from.
   * - in-flight register
     - valid, entry (5), leaf index (5), tag (10)
     - The read presented in the last cycle, whose grant arrives in this cycle. Its leaf selects the word in the next cycle.

At the end of every cycle the port chooses the read to present next among its held entries, after the grant seen in this cycle has freed its entry, and a read written in this cycle can be chosen at once. Root reads go before the others. Within each kind a read other than the one in the present register goes first, the oldest of them, and the read in the present register, whose grant is not yet known, is chosen again only when no other read of its kind waits. It is then presented with ``again`` set. A leaf takes a read marked ``again`` only if its own grant register for that port is clear, that is, if it refused the same read in the cycle before, so a read is never granted twice. A read presented again after its grant reads no bank, and its entry is freed in that cycle. Exactly one word with its tag returns for every read written.

An entry freed by a grant seen in cycle t + 1 can be written again in cycle t + 2 and presented in t + 3, so an entry serves one read every three cycles. The three other entries keep a port at one read a cycle, and the two root entries take two root reads every three cycles. ``rh_fetch`` does not see kills, so reads of a killed context that wait in a buffer are granted and answered like any other, whether or not the leaf still holds the run, and ``rh_tiebreak`` drops them by their tag. Banks have no reset and no kill, so such a word may be stale. Entries, present, in-flight and grant registers are reset empty, and no grant is registered in the first cycle after reset, because no read is presented in it.

Write granule reads
^^^^^^^^^^^^^^^^^^^

A write granule read at ``lanes`` 2 and 4 is presented straight from the port and is always granted in the cycle in which it is presented, because the reads of one cycle at one leaf are consecutive granules of one run and lie in different pairs. ``granule_credit_o`` then stays at 2. At ``lanes`` 8 a refused write read waits in an ordered two-entry buffer (``rh_fetch_granule_port``), later reads of the port queue behind it, and ``rh_write`` must present a read only while ``granule_credit_o`` is not zero.

The grant of a write read is decided once for all leaves in ``rh_fetch_granule_grant``, from the presented reads alone, by the rule that the leaf's banks apply: a read is granted when the lowest port that presents a read to the same leaf and bank pair asks for the same bank row. The leaves give no grant, so the path from a granule request to the grant passes through neither a leaf nor the ``fan_in``-wide OR of the leaves. ``rh_write`` sees no grant at ``lanes`` 2 and 4. The port loads its leaf pick from the grant, and at ``lanes`` 8 its buffer pops on it in the cycle in which it presents. Each leaf still chooses the row that each bank pair reads by its own copy of the rule, and it takes the grant only to pick the granule data of a granted read. An assertion in ``rh_fetch_bank`` checks that the grant of every write read that the leaf takes agrees with the leaf's own choice. The granules of a port return in the order of its reads. The port swaps the halves of a granule that lies in an odd entry, once for all leaves.

Leaf decision
^^^^^^^^^^^^^

Every input of the decision is a register: the present registers of the engine ports and, for write reads, the request register of ``rh_write`` at ``lanes`` 2 and 4 or the head of the granule port buffer at ``lanes`` 8. In every cycle each leaf decides as follows:

#. Write granule reads. The lowest write port that asks for a bank pair wins it, and every write port that asks for the same pair and bank row shares the read. ``rh_fetch_granule_grant`` grants by the same rule. Each granule port decodes the leaf field of its read to a one-hot once, as the word ports present theirs, and each leaf takes the write reads that carry its bit.
#. Port p asks this leaf when its present register is valid, its leaf one-hot has this leaf's bit, and it is not a read marked ``again`` that this leaf granted in the cycle before. A word read is open when it asks and no write read holds its bank pair in this cycle, at any row.
#. Each of the four classes picks among its eight open reads, the root's read first and then the lowest port number. The four picks are made at once and do not depend on each other.
#. For every bank the lowest class whose pick lies in that bank sets the bank row. A higher class whose pick lies in the same bank is granted when its row is that row and refused otherwise. The six pairwise compares of the picks' one-hot banks are formed in parallel.
#. A granted class grants every open read of its class in this leaf whose word address equals that of its pick. Reads of other classes on the same bank and row are granted by their own class picks, and the bank serves them with one read.

An engine read never shares a bank pair with a write read, not even at the row of the write read. Each bank has one read port, and a shared read would need the row picked among the write ports and a row compare per engine port in the open check. That check lies on the input path of ``rh_fetch`` from the granule request to the bank address, which is the worst path of the unit. At ``lanes`` 2 and 4 the rule costs the engines no useful read, because a row of a bank pair holds exactly one granule. An engine read at the row of a write read would read the same granule, which belongs to a record that has already left the root. No request in progress reads such a record, and only a read whose word its context has already dropped can meet the write read. At ``lanes`` 8 row r of pair p holds granules 8r + p and 8r + 4 + p, so a write read of granule g in the even entry of its row refuses an engine read of granule g + 4, and that read loses one cycle at each such meeting. For 16-byte records g + 4 lies four records behind the one being written.

The grant registers of the 32 ports, the bank rows at the macro inputs, the column picks of the four outputs and the granule picks are loaded at the end of the decision cycle, so the read cycle holds the macro output, an 8:1 AND-OR in the leaf output and a ``fan_in``:1 AND-OR in the port. The write reads are the only input of the decision that comes from outside the unit, so the input path of ``rh_fetch`` runs from the granule request through the leaf compare, the pair pick and the open check into the class picks and a bank address.

.. list-table::
   :header-rows: 1

   * - Case
     - Behaviour
   * - Refused read
     - R is presented in t and refused. If no other read of its kind waits, R is presented again in t + 1, marked ``again``, and its leaf, whose grant register for the port is clear, decides it afresh. Otherwise the port presents the other read in t + 1, and R is presented again in t + 2 at the earliest.
   * - Read presented again after its grant
     - R is granted in t and presented again in t + 1, because nothing else of its kind waits. Its leaf sees its own grant register for the port set and does not take R, so R is neither granted nor read twice. The port sees the grant in t + 1 and frees the entry, and R is not in flight in t + 2. A root read granted on its first presentation is presented once more in this way when no other root read waits, which costs its port one cycle.
   * - Two reads of one class in one leaf at two words
     - The class takes the lower port in t. The other read is refused, presented again in t + 1 if its port has nothing else, and granted then, so the class serves k such reads in k cycles.
   * - Two ports on one word, same class
     - Both present in t. The class pick takes the lower port (or the root's read), the other read has the same address, so both are granted in t, the bank reads once in t + 1, and both ports receive the word in t + 2 with their own tags.
   * - Two ports on one word, different classes
     - Each class picks its own read. The bank and row agree, so neither is refused, and the bank serves both with one read. A read that its class does not pick is refused like any other.
   * - Two classes on one bank, different rows
     - The lower class is granted and sets the bank row. The higher class is refused in t, and its output is idle in t + 1.
   * - Word read on a pair held by a write read
     - Not open in that cycle, at any row, so it never takes part in a class pick. The check is the AND of the port's pair one-hot with the held pairs.

Assertions in ``rh_fetch_bank`` check that no engine read is granted on a bank whose pair a write read holds (``write_first``), that no bank is read at two rows in one cycle, and that no read is granted twice. ``rh_fetch_granule_grant`` checks that at ``lanes`` 2 and 4 every write read is granted when presented (``write_bound``). At ``lanes`` 8 ``rh_fetch_granule_port`` checks that a write read waits fewer than 3 x ``lanes`` cycles (``write_bound``), and ``rh_fetch_word_port`` checks the credit against its buffer, that a port with a waiting read presents one, and that no read of another node is presented while a root read waits.

Tie path
~~~~~~~~

A node settles prefix ties by requests to ``rh_tiebreak``. A request carries the handles (run id and sequence) of up to ``w`` = 3 x ``lanes`` records of each input, taken in input order from the first record whose order is not yet settled, and whatever records are present up to that cap. The engine reads each record's key from its stream buffer, compares every A record with every B record, and returns the position of each record in the merged order of the request, together with the number of records of each input that are settled. Because each input is already in order, the merged order of A[0..NA-1] and B[0..NB-1] fixes the first m outputs of the true merge, where m is the number of records that come before both last records (an input that ends inside the request counts as having no last record). The node then takes every step that lies inside the settled records, and it sends its next request as soon as the reply arrives, so its steps overlap the next round trip.

Node side
^^^^^^^^^

Each input holds up to 2 x ``w`` + ``lanes`` - 1 records in its input store behind its input FIFO: fewer than ``lanes`` settled records left from an earlier reply, ``w`` settled by the last reply and ``w`` for the next request. The store, the windows, the unsettled counts, the request items and the cross-tie check only ever hold records of the current group, because the store takes no block past the input's end marker until the group closes. Settled records always form the head of each store (``settled_a`` and ``settled_b`` records). Only settled records carry a rank, which is their position in the node's own count of settled records, kept modulo the next power of two above twice that record count. A reply gives the items it settles the ranks ``next`` + position, and ``next`` advances by m. Items that the reply leaves unsettled take no rank. The select and the network compare the rank minus ``consumed`` (the count of settled records that have left the node), which is small and never wraps.

The compare key of a record in the select and the network is, from the top: beyond the held records, pad, not settled, then for a settled record its relative rank and for any other record its prefix followed by the run id (keys of at most 8 bytes only), then input and window position. Settled records come before every record that is not settled, because a request settles a prefix of the true merge of everything the node still holds, and this holds in the key even for runs that are out of order in memory, so a step never takes a record of an outstanding request. Unsettled records of one input keep their order by window position, so each window stays sorted by the key.

.. list-table::
   :header-rows: 1

   * - Rule
     - Condition
   * - step
     - Both windows full or ended, room above, and either ``settled_a`` + ``settled_b`` >= ``lanes``, or no request outstanding or raised in this cycle and no cross pair of unsettled real records in the two windows with equal prefixes on a long key.
   * - request
     - Key longer than 8 bytes, no request outstanding, both windows full or ended, at least one unsettled real record on each input, a cross prefix tie among the unsettled records of the windows or a tie seen by the engine in the previous request, and on each input either the input ended inside the request, ``w`` unsettled records present, or fewer than ``lanes`` settled records in the node. Its items are the records after the settled ones, which a step in the same cycle cannot take.
   * - apply a reply
     - The reply must carry the node's slot and the tag of its outstanding request. The ``settled_a`` items of A take ranks at store positions from the current ``settled_a`` onwards, and likewise for B. Steps taken while a request is outstanding consume only settled records, so the request's first record is still at the settled count when the reply arrives.

A node never waits for more records than its two windows. With both windows full, every reply settles at least one record, and a request with ``lanes`` unsettled records on each input settles at least ``lanes``, so a node whose windows are full always steps within a bounded number of round trips.

Requests and replies
^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``node``
     - 7
     - Heap index of the requesting node.
   * - ``slot``, ``key_len``, ``rec_code``
     - 2, 6, 2
     - Job slot of the node's group, its key length and record size.
   * - ``a_ended``, ``b_ended``
     - 1 each
     - The input's last real record of the group is inside the request.
   * - ``tag``
     - 1
     - Toggles with every request of the node, returned in the reply.
   * - items
     - 2 x ``w`` x 16
     - Valid, run id and sequence, A items first. Valid items form a prefix of each half.
   * - reply ``rank``
     - 2 x ``w`` x 6
     - Position of each valid item in the merged order of the request.
   * - reply ``settled_a``, ``settled_b``
     - 6 each
     - Settled items of each half (a prefix of each half).
   * - reply ``tied``
     - 1
     - Some cross pair of the request had equal prefixes.
   * - reply ``node``, ``slot``, ``tag``
     - 7, 2, 1
     - Copied from the request.

A and B never hold records of the same run, so a cross pair that ties on all key bytes is ordered by run id. The sequence orders records of one run, which only meet inside one input.

Engines
^^^^^^^

``rh_tiebreak`` has four engines. Each engine has one array of 32-bit cross compares and two request contexts, so eight contexts in all. Context 0 of engine 0 takes every request of the root and no other, because the root never has two requests outstanding. The other seven contexts take the requests of the other nodes, at most one per cycle, from the highest tree level that asks and round robin inside a level, into a context of an idle engine if there is one and otherwise into any free context. A root request can be accepted in the same cycle. A request of a slot killed in the same cycle takes no part in the choice and is not accepted.

A context has S = 2 x ``w`` + 4 slots, 28 at the default: one per item and four end slots, which read word 0 of A[NA - 1], A[0], B[NB - 1] and B[0] in this order, so that in a full request an end slot and its item use different leaf word outputs. Each slot has one 64-bit word register, which holds the word of the step in progress, and the root context has two per item slot. The request register and the word registers are written through ``rh_gated_reg``.

A context compares word by word, most significant word first, and reads a word of an item only while the item is in a cross pair whose order is still open.

#. The first step reads word 1 of every valid item and word 0 through the end slots. Its high half is compared in the same cycle as the four end words. When the end words are equal, every item has the same prefix, so the request is tied and the compare goes on with word 1.
#. When the end words differ, the context clears its pair flags, drops the words read so far, and starts again from word 0 of every item. The request is then tied when some cross pair is still open after word 0.
#. Every later step reads the next word of the items that are still open after the high half of the current word, so the reads of a step are written while the low half of the word before is compared. The last word masks the bytes past ``key_len``.
#. The context replies once the last word is compared or no pair is open. Pairs still open then tie on every key byte and are ordered by run id.

The run order of every cross pair is formed once for each accepted request, by one array of 6-bit run id compares for the root and one for the other seven contexts, and loaded into the pair's less flag. A word compare overwrites the flag only when it decides the pair, so a pair that ties on every word still holds its run order at the reply, and the engines need no run id compare of their own. The restart from word 0 leaves the flags as loaded, because it follows the first compare of the request.

The array compares the high 32 bits of a word in one cycle and the low 32 bits in the next. It passes to the other context of its engine only between words, and when both are ready the context whose node is at the higher level goes first, so its compare waits at most the one cycle in which the other finishes a word. The array holds ``w`` x ``w`` cross pairs (36 at ``lanes`` 2, 144 at the default and 576 at ``lanes`` 8), and each pair keeps a decided and a less flag per context. The words leave the context unmasked. The engine selects each 32-bit operand by an AND-OR over the context, the word register and the half, and the byte enables of that select carry the mask of the last word, so neither the mask nor the register select is repeated in every context. In the cycle after the last low half the co-ranks, positions and settled counts are formed from the flags, and the reply register is loaded. The co-rank of A[i] is the count of B items before it, A[i] is at position i plus its co-rank, and the settled counts follow from the last items of both halves and the two ended flags.

A word register takes a new read once the high half of the word it holds is compared, because a word returns at the earliest three cycles after its read is written. A context with one register per slot therefore takes five cycles per word step without conflicts: the write into the request buffer, the grant, the bank read, the word into the register and the high half. The root context reads ahead. Word n of a slot goes into register n mod 2, so the root writes the read of a slot's next word as soon as that register and the port's root entry are free, without waiting for the compare. A restart from word 0 and a new request mark the reads still outstanding as dropped, and their words are discarded when they return. A register with a read outstanding takes no new read, so a word never lands in a register that waits for another.

Word ports
^^^^^^^^^^

Slot i of context c reads on word port (i + S x c) mod 32 (``RhEngineWordPorts``). At the default the 28 slots of a context use 28 different ports and each port serves 7 slots, one of each of seven contexts. At ``lanes`` 2 a port serves 4 slots and at ``lanes`` 8 it serves 13, and two slots of one context can then share a port and are read in turn. A returned word goes only to the slots of its own port, so the engine side has no crossbar.

Each port writes at most one read per cycle into its request buffer in ``rh_fetch``. The buffer has two entries for the root and three for the other nodes. The port writes the root context's read when a root entry is free, and otherwise the read of the slot whose node is at the highest level, then the lowest context and slot, when one of the other entries is free. The order of the eight contexts by level and number is formed once for all ports. A slot offers its granule and word index, and the port adds them only for the read that it writes.

.. list-table::
   :header-rows: 1

   * - Signal, per port
     - Type
     - Direction
     - Meaning
   * - ``word_req_valid_o``, ``word_req_o``
     - ``rh_word_req_t``
     - out
     - A read is written into the port's buffer in this cycle: ``leaf``, word address ``addr``, ``root`` (into the root entry) and ``tag``.
   * - ``word_credit_i``
     - ``rh_word_credit_t``
     - in
     - ``root``: a root entry is free. ``other``: the number of free other entries, 0 to 3. Registered in ``rh_fetch``, so an entry freed by a grant is seen in the cycle after the port sees the grant.
   * - ``word_rsp_valid_i``, ``word_rsp_i``
     - ``rh_word_rsp_t``
     - in
     - The word and the tag of a read, two cycles after its grant.

The tag (``rh_word_tag_t``) names the context (3 bits), the slot (6 bits) and the word register (1 bit). Word k of an item lies at word address 2 x g + k modulo 512, where g is the low 8 bits of the item's sequence. The engines take the request and response types as the type parameters ``word_req_t`` and ``word_rsp_t``.

``rh_fetch`` must grant every read written into a buffer, at the earliest in the cycle after it is written, and return each word exactly once with its tag. The reads of a port can be answered in another order than they were written, because a refused read waits while another read of its kind is presented. A port carries at most one word per cycle. The engines never write a read without a free entry and keep no timer on a read, so they wait for refused reads without limit.

Kill and changes of job
^^^^^^^^^^^^^^^^^^^^^^^

A kill marks the slot's contexts. They write no further reads and start no further compares. Their reads that wait in a request buffer or are in flight still return and are dropped, they send no reply, and each context is freed once none of its reads is outstanding. A kill in the cycle in which a context would reply blocks the load of the reply register, and a reply register that is already loaded is not driven in the cycle of a kill of its slot. ``rh_quiet_track`` reports quiet for the slot once no context and no reply register holds it. A node clears its settled counts, ranks and outstanding request when its group dies, and ignores replies while it has no request outstanding. A node applies a reply only when it has a request outstanding and the reply's slot and tag match it, so a reply of an older request can never land in a later group. Every request carries its own key length and record size, and never spans an end marker, so groups of different jobs and key lengths can be tied in the tree at the same time.

Write progress
^^^^^^^^^^^^^^

The engines read through the word ports and ``rh_write`` through the write granule ports of the same banks, and the top level connects both to ``rh_fetch``. Write progress never depends on the engines. In every leaf a write granule read is granted before any engine read, and an engine read is granted on a bank only when no write read holds its bank pair (Word banks and read ports). A write read therefore loses only to a lower write port on the same bank pair at another row, which the bank map rules out at ``lanes`` 2 and 4, so there every write read is granted in the cycle in which it is presented. At ``lanes`` 8 the lowest pending write port is granted in every cycle, and a block holds at most 3 x ``lanes`` granules, so its reads end within 3 x ``lanes`` cycles of its first read (``write_bound``). ``rh_write`` then waits only for the root, its four block entries and the write channel.

The engines make progress as well. A refused engine read stays in its request buffer and is presented again, and a leaf word output grants a read in every cycle in which one of its class is open and its bank is free. A bank is held against the engines only by write reads, which stop once the root FIFO is empty. A read can be passed over by reads of the root and of lower-numbered ports. Each of those belongs to a request in flight, and new requests come only from nodes that receive records. While a node waits on the refused read, its parent and every node above it run out of records from that side and stop, the other subtrees stop once the FIFOs above them are full, and the requests in flight end, so every engine read is granted. No cycle of waits can form, because write reads wait for nothing that the engines hold.

Budget at use case 2
^^^^^^^^^^^^^^^^^^^^

With random suffixes each next record of the merge comes from A or B with equal chance, and a full request settles records until one input reaches its last item. The expected settled count is the sum over x = 0 to ``w`` - 1 of 2 C(``w`` - 1 + x, x) 2^-(``w`` + x) (``w`` + x), which is 20.13 for ``w`` = 12. A request is never smaller than ``w`` settled records when both inputs hold ``w`` unsettled records.

The read budget is worked at the default (``lanes`` 4, ``w`` 12) with 24-byte keys in 32-byte records, every prefix tied, five levels and a root rate of 1.25 records per cycle, a quarter above the target. Each level then moves 1.25 records per cycle and sends 1.25 / 20.13 = 0.0621 requests per cycle. A request reads 24 + 4 + 24 = 52 words when the first suffix word ties and the second differs, as the use case states, and 24 + 4 = 28 words when the first suffix word already differs. With 52 words each level needs 0.0621 x 52 = 3.23 words per cycle.

The issue cycles and port cycles come from a bank model of one request, which was run outside the project: the runs of each item drawn among the node's runs, consecutive records of one run at consecutive positions, the bank and output rules of Word banks and read ports, and 2.5 granule reads per cycle of ``rh_write`` at random places, over 20,000 requests per level. A port cycle is a cycle in which a port presents a read, granted or refused. The table was worked with granule g placed in pair (g + e) mod 4. A second run of the model with the bank map as built gives the root 2.15 and 1.95 issue cycles, against 2.08 and 1.95 for that placement, so the table is kept.

.. list-table::
   :header-rows: 1

   * - Level
     - Runs per input
     - Words per cycle needed
     - Issue cycles, step 1 and step 2
     - Port cycles per word
     - Port cycles per cycle needed
     - Port cycles per cycle supplied
   * - 0 (root)
     - 16
     - 3.23
     - 2.03, 1.89
     - 1.08
     - 3.50
     - 32.00
   * - 1
     - 8
     - 3.23
     - 2.30, 2.13
     - 1.16
     - 3.75
     - 28.50
   * - 2
     - 4
     - 3.23
     - 2.81, 2.49
     - 1.33
     - 4.30
     - 24.75
   * - 3
     - 2
     - 3.23
     - 3.49, 3.04
     - 1.66
     - 5.38
     - 20.45
   * - 4
     - 1
     - 3.23
     - 4.54, 3.84
     - 2.21
     - 7.14
     - 15.07
   * - total
     -
     - 16.15
     -
     -
     - 24.07
     - 32.00

The supply of a level is what the 32 ports leave after the levels above it. Every port serves the higher level first, but a leaf output ranks only the root first and then the port number, so below the root the column is an upper bound. The deep levels need more port cycles per word, because their items crowd few leaves: at level 4 the 12 items of an input come from one run, so four leaf word outputs take at least three cycles. The 128 leaf word outputs carry the 16.15 words per cycle at 13 % each, and the 256 banks, with the 5 bank reads per cycle of ``rh_write``, are 8 % busy. A granted root read is presented once more when no other root read of its port waits, one port cycle for each root read, at most 3.23 per cycle at level 0. The ports therefore need at most 24.07 + 3.23 = 27.30 of the 32 port cycles they supply, 85 %. With the first suffix word drawn at random the need is 13.34 port cycles per cycle, 42 %, and about 15 with the 24 reads of word 2 that the root then makes ahead in vain.

The root bounds the rate. Its round trip with 24-byte keys whose first suffix word ties, without conflicts, is as follows:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - Request valid at the root, accepted into the root context.
   * - 1
     - 28 reads into the root entries of the request buffers: word 1 of every item, word 0 of the end items.
   * - 2
     - Those reads presented and granted.
   * - 3
     - Bank reads of word 1. The 24 reads of word 2 into the second root entries.
   * - 4
     - Words 1 on the ports, loaded into the first slot registers. Reads of word 2 presented and granted.
   * - 5
     - High half of word 1 compared, end prefixes compared. Bank reads of word 2.
   * - 6
     - Low half of word 1 compared. Words 2 loaded into the second slot registers.
   * - 7, 8
     - High and low half of word 2 compared.
   * - 9
     - Co-ranks, positions and settled counts into the reply register.
   * - 10
     - Reply at the root, ranks applied.
   * - 11
     - Next request valid.

When word 1 decides every pair, the reply is loaded in cycle 7 and the round trip takes 9 cycles. At ``lanes`` 8 two root slots share 20 of the ports, and a port carries up to four root reads of one request (slots i and i + 32, words 1 and 2), which its two root entries take in cycles 1, 2, 4 and 5. The directed case ``word_port`` with ``+free_banks`` (``make test-mtree``) checks the root round trip on free banks.

With the conflicts of its reads the bank model gives the root a round trip of 12.4 cycles, and the array adds about 0.4 cycles on average, because the other context of engine 0 holds it in about 18 % of the cycles (one seventh of the 0.25 requests per cycle below the root, five array cycles each) and can delay each of the two words by one cycle. The root therefore settles 20.13 / 12.8 = 1.58 records per cycle against the 1.25 of the budget. Without the reads ahead each word step of the root would take the five cycles of the other contexts, the round trip would be 16.4 cycles with conflicts, and the root would settle only 1.23 records per cycle. With the first suffix word at random the round trip is 9 cycles and about 1.5 for conflicts and the array, 1.9 records per cycle.

The levels share ports, leaf outputs, banks, arrays and contexts, so a cycle model of all five levels at once was run as well, outside the project. It follows the rules above with the request buffers, the reads ahead of the root and the bank map as built, and has the other levels send 0.0621 requests per cycle each at random and ``rh_write`` make 2.5 granule reads per cycle. It gives the root 1.58 records per cycle, with 7.4 of the 8 contexts busy on average. A node at level l moves 1.25 / 2^l records per cycle and settles 20.13 records per request, so it may take 20.13 x 2^l / 1.25 cycles per request.

.. list-table::
   :header-rows: 1

   * - Level
     - Cycles a request may take
     - Mean cycles from request to reply
     - 99th percentile
   * - 1
     - 32.2
     - 24
     - 37
   * - 2
     - 64.4
     - 27
     - 49
   * - 3
     - 128.8
     - 35
     - 77
   * - 4
     - 257.7
     - 90
     - 368

The contexts saturate at 1.1 times the request rate of the budget, so they are its smallest margin. Neither model has the registered grant: in both a port sees its grant in the cycle of the decision, and the second presentation of a granted root read is not counted. The rates that ``make measure`` gives at the top level are lower than these models give, and which rule costs the cycles (a granted root read presented once more, a refused read of another node that waits behind another read of its port, or an engine read refused on a pair that a write read holds at another row) has not been traced.

With 40-byte keys whose suffix words all tie but the last, a request needs four word steps, and the root reads words 3 and 4 as its registers free up. With prefixes tied in groups of about four, the end prefixes of a request mostly differ, so the context reads word 0 of every item and then word 1 of the tied items, one word step more than a request of fully tied prefixes. No target applies to either case.

The rates of the tree alone are measured on the 8-way tree at ``lanes`` 4 against the word-port model of the tree testbench, with the leaves always full, the root never stalled, and 8 % of the bank pairs held by write reads in every cycle.

.. list-table::
   :header-rows: 1

   * - Case
     - Target, records per cycle at the root
     - Make target
   * - 8-byte keys
     - 3.6
     - ``test-mtree-rate-short``
   * - 24-byte keys, every prefix tied
     - 1.0
     - ``test-mtree-rate-tied``
   * - 40-byte keys, every prefix tied
     - none
     - ``test-mtree-rate-tied-long``

In the 8-way tree each leaf holds about three of the root's items, so its reads meet more conflicts than the budget assumes for 32 leaves.

Comparators and storage
^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Item, at the default
     - Size
   * - cross compares
     - 4 arrays x 144 pairs x 32 bits
   * - run id compares at request intake
     - 2 arrays x 144 pairs x 6 bits
   * - word registers
     - 8 contexts x 28 slots x 64 bits, and 24 x 64 bits for the second registers of the root context
   * - pair flags
     - 8 contexts x 144 pairs x 2 bits
   * - request registers
     - 8 x 404 bits
   * - reply registers
     - 4 x 143 bits (positions of 5 bits)
   * - engine request buffers in ``rh_fetch``
     - 32 ports x 5 entries x 26 bits
   * - request register per node
     - 24 items x 16 bits and the header, about 0.4 kbit
   * - node input FIFOs
     - 2 x 6 blocks of 323 bits, 3.9 kbit per node
   * - node input stores
     - 2 x 28 records of 80 bits with a 6-bit rank each, 4.8 kbit per node
   * - all 31 nodes
     - about 280 kbit

The word registers are flops, because each is written by its own port and the array reads the word of every item of a context at once.

Merge node input store
~~~~~~~~~~~~~~~~~~~~~~

Each input of a merge node has an input FIFO and, behind it, an input store (``rh_mtree_window``). The FIFO covers the blocks in the child's merge network when room drops. The child steps only while the FIFO holds at most depth minus ``Reserve`` blocks, and up to ``Reserve`` = log2(2 x ``lanes``) + 2 blocks can still arrive (the log2(2 x ``lanes``) + 1 blocks in the network registers and the block of the step taken in that cycle). One more block lets the child keep stepping while the parent drains, so the depth is ``Reserve`` + 1, six blocks at the default. The store holds two request windows per input, and it is the node's elasticity and what the overlap of requests needs. The tree rate tests of ``make test-mtree`` check the untied and the tied rate with these sizes.

The store holds up to s = 2 x ``w`` + ``lanes`` - 1 records (27 at the default) in 7 rows of ``lanes`` records, one record more than s, at every ``lanes``. Record r of the input sits in bank r mod ``lanes``. A block leaves the input FIFO into the tail row, lane i into bank i, and no record moves after that. A one-hot head pointer (row and lane) marks the first held record and a one-hot settle pointer the first unsettled one, always ``settled`` records after the head. Each pointer keeps, per bank, the row of the first record at or after it. An end marker is taken from the FIFO head into ``ended`` and is never written into the store, and no block behind it is appended until the group closes. The store therefore holds one group, and a request never reaches past the marker. ``count``, ``settled``, ``ended``, the ranks, the request rules and the replies have the meaning given under Node side.

.. list-table::
   :header-rows: 1

   * - Register
     - Width at the default
     - Meaning
   * - head row, head lane
     - 7 and 4, one-hot
     - Place of the first held record.
   * - head row selects
     - 4 x 7, one-hot
     - For each bank, the row that holds its window record: the head row for banks at or above the head lane, the next row for the others.
   * - settle row, settle lane, settle row selects
     - 7, 4 and 4 x 7, one-hot
     - The same for the first unsettled record, which is always ``settled`` records after the head.
   * - tail row
     - 7, one-hot
     - Row of the next block.

The tail is always at the start of a row, because every block is ``lanes`` records and a group closes only with ``count`` = 0. Pointers are one-hot, so a wrap from row 6 to row 0 is a rotate and needs no compare. Every decision uses ``count`` and ``settled``, never a difference of pointers.

The four operations below can happen in the same cycle, and none of them moves stored data.

.. list-table::
   :header-rows: 1

   * - Operation
     - Condition
     - Action
   * - append
     - The FIFO head is a live block, not an end marker, ``ended`` is clear and ``count`` <= s - ``lanes``.
     - The block is written into the tail row, which then advances by one. ``count`` grows by ``lanes``.
   * - step
     - As under Node side.
     - The head lane advances by k, with the carry into the head row, and the head row selects are set for the new head. The settle pointer moves with the head only when k exceeds ``settled``, which needs no request outstanding.
   * - reply
     - As under Node side (apply a reply).
     - Item j below ``settled_a`` (or ``settled_b``) writes ``next`` + its rank into the rank store at bank (settle lane + j) mod ``lanes``, in the row j div ``lanes`` after that bank's settle row select. The settle pointer then advances by the settled count.
   * - request
     - As under Node side.
     - Item j of the input is read from the same place as a rank write of item j, so each bank serves three handle reads (pad, run, sequence) at its settle row select and the two rows after it. Items at or past ``count`` - ``settled`` are invalid.

The window read is the only wide read. Each bank reads one record and its rank, 86 bits, from its head row select through a 7:1 AND-OR, and window lane i takes bank (head lane + i) mod ``lanes``. A window lane past ``count`` shows a stale entry, which the compare key already marks as beyond the held records. A killed group clears ``count``, ``settled`` and ``ended``, moves the head and the settle pointer to the tail and leaves the store as it is.

.. list-table::
   :header-rows: 1

   * - Case
     - Rule
   * - Append and step in one cycle
     - The append needs ``count`` <= s - ``lanes``, so at most six rows hold records and the tail row is free. The window reads the old contents, ``count`` becomes ``count`` + ``lanes`` - k, and the new records are read from the next cycle. With ``count`` = 0 the head is the tail row, and no step is taken in that cycle, because the window is not full.
   * - Rank write for records being taken
     - With a request outstanding a step takes only settled records, which lie below the settle pointer, and a reply writes from the settle pointer onwards, so the two never meet. A step in the cycle of a reply uses the old ranks and ``settled``. A step that takes past ``settled`` has no request outstanding, so no reply is applied in that cycle.
   * - Pointer wrap
     - The rows form a ring of 7, and the append rule keeps the tail off every row that holds records. Ranks wrap modulo 2^``RankW``, and the compare uses the rank minus ``consumed``.
   * - Kill during a tie request
     - Rank writes are enabled only by an applied reply, which needs a live group and a matching slot and tag, so a late reply writes nothing. The FIFO drops the slot's blocks at its head.

.. list-table::
   :header-rows: 1

   * - Store, per input
     - ``lanes`` 2
     - ``lanes`` 4 (default)
     - ``lanes`` 8
     - Kind
   * - input FIFO
     - 5 x 163
     - 6 x 323
     - 7 x 643
     - flops, one clock gate per entry
   * - store records
     - 14 x 80 (7 rows of 2)
     - 28 x 80 (7 rows of 4)
     - 56 x 80 (7 rows of 8)
     - flops, one clock gate per row
   * - store ranks
     - 14 x 5
     - 28 x 6
     - 56 x 7
     - flops
   * - pointers
     - 53
     - 85
     - 149
     - flops
   * - request register (per node)
     - 12 x 16 + 20
     - 24 x 16 + 20
     - 48 x 16 + 20
     - flops, one clock gate

The rows of the store, the entries of the input FIFO (``rh_fifo_gated``) and the node's request register are written through ``rh_gated_reg`` (Clock gates). The ranks are written record by record and keep their hold path.

The select loop runs from the head registers through the window read, the compare keys, one rank of ``lanes`` compares of the 76-bit keys and the priority encode of k, to the pointer add that sets the next head lane, head row and head row selects. ``count`` and ``consumed`` are in the loop as well. The loop ends in a rotate of the one-hot head lane by k, the carry into the one-hot head row and the per-bank row select, about five levels that drive 40 flops. It begins with the window read, a buffer tree of about three levels from each row select to its 86 gate inputs, a 7:1 AND-OR of three levels and a 4:1 rotate of two levels. Assertions in ``rh_mtree_window`` check that the pointers are one-hot, that the row selects follow their pointers, that the head and the tail span ``count`` records and the settle pointer lies ``settled`` records after the head, and that the store never holds more than s records. The node's cells and timing at the default, against its target of 50,000 cells, are given in Synthesis and layout (Units).

Stream-buffer bound
~~~~~~~~~~~~~~~~~~~

In a stalled tree every node on the path from a starved run to the root waits on its input towards that run, so that input holds fewer than ``lanes`` records, and every pipeline on the path drains into the FIFO above it. Ties do not change this, because a tied node requests with the records present and steps within a bounded number of replies once both windows are full. The run's records in the tree are then fewer than levels x ``lanes`` plus the FIFO contents on the path. At ``fan_in`` 64, ``lanes`` 8 and 48-byte records this is 6 x 7 x 48 = 2,016 bytes plus one 128-byte beat, within 4 KiB.

Memory traffic
--------------

The read multiplexer serves ``rh_host``, ``rh_extract``, ``rh_fetch`` and ``rh_gather``, and the write multiplexer ``rh_host``, ``rh_rungen``, ``rh_write`` and ``rh_gather``. The AXI ID is the job's slot, the client number and the client's own tag. A client that reuses one tag across jobs is held at a change of slot until its earlier bursts are answered, because AXI keeps order only within one ID. ``rh_fetch`` and ``rh_write`` never open one tag under two slots, so they are not held. Every client reserves room for all data of a read burst before it issues the burst and takes write responses at once, so RREADY and BREADY stay high. The write multiplexer passes W beats in AW order. Both multiplexers count the bursts in flight per client and slot from the slot field of RID and BID. A refused read gets its SLVERR beats once every earlier burst of its client and slot has returned, and a dropped write gets its SLVERR response once its data is discarded and every earlier burst of its client and slot has its B. Bursts of the same client under other slots can return before or after a local answer and interleave with its beats, as bursts of different IDs do at the port.

Each client port of a multiplexer has its own two-entry skid buffer (``rh_skid``), and the port's ``req_ready_o`` is the buffer's registered ready. No input of a multiplexer therefore reaches one of its outputs without passing a flop. A buffer refuses a request only while both its entries are full, so every client can have one request taken per cycle, and up to four requests, one per client, are taken in one cycle. The round-robin arbiter and the slot hold work on the buffer heads, one grant per cycle, and the granted head goes straight into the first stage of the window guard with no grant register between. A request taken in cycle t can be granted in t + 1 and presented on AR or AW in t + 5 at the earliest. A held client whose next request waits for a change of slot can have two requests taken while it waits. The per-slot count of the read multiplexer (Kills in ``rh_fetch``) adds every request taken in a cycle, up to four, from the cycle in which it enters its buffer. A request in a buffer keeps the multiplexer's idle output low, as one in the grant queue does. The buffers take 4 x (2 x 64 + 3) = 524 flops in each multiplexer, and the grant register they replace had 67.

The window guard acts where the multiplexer grants a request. A request outside the slot's windows is not sent. The multiplexer answers it locally (SLVERR beats for a read, and for a write an SLVERR response after the burst's data has been taken and discarded) and reports a window fault to ``rh_jobseq``.

Errors and abort
----------------

``rh_jobseq`` ends a job on any error report, on a window fault and on an abort. It pulses ``kill`` with the slot to every unit. Each unit drops that slot's commands and tokens, issues no new request for it, takes the responses of its bursts in flight (``rh_fetch`` excepted) and then pulses ``quiet``. The quiet of ``rh_fetch`` waits for the slot's own commands, runs and read requests, never for its read bursts in flight or for an older job's groups or runs ahead of them (Kills in ``rh_fetch``). In ``rh_mtree`` the blocks of a killed slot that wait in a window queue behind another job's blocks stop holding the slot at the kill and are dropped when they reach the head, even if the slot has been reused meanwhile, so the tree's quiet does not wait for an older job's pass either. Once all eight units are quiet and the read multiplexer has had no request of the slot taken and not yet sent or answered for a cycle, ``rh_jobseq`` completes the job and frees the slot. The abort is matched against the live slots in the same cycle in which completions are committed, so a job either completes normally or is aborted, never both.

A unit reports a bus error of a job when the error response arrives, ahead of the end of its command, and it presents no new request of the job once the response has arrived. A request already presented stays up until it is taken. ``rh_gather`` sends its report once the responses of its bursts already issued have arrived, which its bursts in flight bound, and no other unit works on the job in the gather phase. ``rh_jobseq`` kills the slot on the report, and the kill then drains the rest of the command as for an abort, so the completion follows the error response within the bound that an abort has. ``rh_jobseq`` takes a report at the next clock edge and sends the kill two cycles later, one cycle later for each other slot whose kill is pending (three at most). The kill therefore reaches the units three to six cycles after the report, and until then the other units of the job go on presenting requests. The unit that reported sends no second report for the command, neither in the cycles before the kill reaches it nor after, and later error responses of the job in that unit change nothing.

An ABORT matched in the cycle in which ``rh_jobseq`` takes an error report of the job ends the job with that error, and one matched in an earlier cycle ends it ABORTED. When several units report an error of one job in the same cycle, the completion carries the error of the first of extract, run generation, fetch, writer and gather. A window fault of the job replaces BUS_ERROR until the completion is committed.

Kills in ``rh_gather``
~~~~~~~~~~~~~~~~~~~~~~

``rh_gather`` registers ``kill_valid_i`` and ``kill_slot_i`` and acts on a kill in the cycle after it arrives, so that no output of the unit depends on an input port through logic. Let k be the cycle in which the kill is on the port. In cycle k the unit can still present a new read or write request of the slot and send its report of the slot. From k + 1 it presents no new request of the slot, sends no report of the slot and stops its command. A request presented in cycle k or earlier stays up and unchanged until it is taken, as the request handshake requires, and its burst is completed. The W beats of every write burst whose address has been presented are sent, the data of bursts not yet presented are dropped, and every response of the slot's bursts is awaited.

Read requests leave the unit from a request register, which is loaded from the index reader or the reorder buffer, index first, when it is empty or is being taken, so a request can leave in every cycle. The register holds a presented request unchanged while the multiplexer does not take it, also when the index reader asks in the meantime. A loaded request counts against the 32 read bursts of the unit. The raw kill port blocks only the load of the register, in cycle k, so that no read request of the slot is first presented at k + 1 or later. Write requests are presented from the head of the burst queue, and a flag that marks an address presented and not taken keeps it up after a stop.

The quiet output is also a register. The unit chooses the quiet from the killed slots that it will not hold in the next cycle, that is, every killed slot except the slot of a command that is held and not finishing in this cycle, or that is being taken in this cycle. The lowest such slot is reported in the next cycle, one slot per cycle. A quiet in cycle q therefore answers every kill of its slot up to cycle q - 2, and a kill of the slot in cycle q - 1 or q is answered by a later quiet of its own. ``rh_jobseq`` kills a slot again only once it has taken every quiet of the earlier kill and the slot has been completed, at least four cycles after the quiet, so in the block each kill has its own quiet.

.. list-table::
   :header-rows: 1

   * - State of the unit at the kill
     - Quiet of the slot
   * - No command of the slot is held
     - k + 2
   * - The command of the slot is held
     - two cycles after the unit has finished the stopped command

The unit finishes a stopped command once every response of its bursts has arrived and its queues are empty. From k + 1 each queue drops one entry per cycle, and the write data queue does so only after the W beats of every presented write burst have been sent. The deepest queue is the write data queue of 4 x 1,024 / (16 x ``lanes``) beats (128 at ``lanes`` 2). The quiet of a held command's slot therefore comes no later than the latest of the fifth cycle after the command was taken, the third cycle after the last read beat or write response of its bursts, and the cycle 4 x 1,024 / (16 x ``lanes``) + 3 after the later of k and the command's last W beat. Each other slot reported quiet first adds one cycle, three at most. Compared with a kill that acts in its own cycle, the quiet of a slot with no command held comes one cycle later, and a slot with a command can have one more burst to drain, the one first presented in cycle k. Reads stay within the 32 bursts of the unit and writes within its 32 outstanding write bursts, so the drain named in the use case 4 row of the budgets grows by one cycle and one burst at most. A read request takes one cycle longer to reach the port than from the unit's own request logic. The registers add 72 flops at ``lanes`` 2 (``make pnr-synth-rh_gather``): the read request register and its valid flag (65), the kill valid and slot (3), the quiet valid and slot (3) and the flag of a presented write address (1). The killed flags of the four slots were kept before as well.

A report of the slot that leaves in cycle k is an OK or BUS_ERROR report of a command that has finished. ``rh_jobseq`` ignores every report of a slot that it is killing, because the slot is in its kill state from the cycle after the kill decision, before the kill pulse leaves, so such a report changes neither the completion nor its status.

``rh_jobseq`` withdraws a gather command from the cycle after it decides the kill, and the kill pulse reaches the unit one cycle later at the earliest, so a command of a killed slot is never taken after its kill. A command of a slot that is killed and not yet quiet, as a testbench can present it, is held and stopped without presenting a request, and the slot is reported quiet in the fifth cycle after the command was taken.

Quiet of the merge tree
~~~~~~~~~~~~~~~~~~~~~~~

Let k be the cycle in which ``kill_valid_i`` names a slot. From cycle k no merge node steps or closes a group of the slot, and the node clears its windows, its settled counts and its outstanding request at the end of cycle k. Each node registers the dead flags of the slots and gates its output with the registered copy, so ``out_valid_o`` comes from flops (four flops per node, 124 at ``fan_in`` 32). A block of the slot that leaves a node's merge network in cycle k is therefore still passed up. A parent queues it as dead, because the slot is dead at its input in that cycle, and drops it at the head, and in the root queue it is handled as the other blocks of the slot there. From k + 1 no node passes a block of the slot. The tie request (``tie_req_valid_o``) is the request register alone. In cycle k a request of the slot can therefore still be presented, and the register is clear from k + 1. The node does not rely on ``rh_tiebreak`` refusing it. A request taken in cycle k belongs to a context of a killed slot, which sends no reply (Kill and changes of job), and the node ignores replies while it has no request outstanding. Blocks of the slot that wait in a node's input queue are dropped when they reach its head, and blocks of the slot already in the root queue leave it in queue order through the root port, where ``rh_write`` drops them.

``rh_mtree`` reports the slot quiet in the first cycle, from k + 4 on, in which no node holds a window, a merge network register or a tie request of the slot, no block of the slot is in the root queue, no new kill of the slot arrives and no lower slot is reported quiet. The node flags are registered, and the fixed age of four cycles covers them. From the quiet until the first block of a group of the slot that ``rh_jobseq`` presents after the job's completion, no block of the slot leaves the root.

The quiet comes no later than the later of k + log2(2 x ``lanes``) + 2 and the cycle after the slot's last block has left the root queue, plus one cycle for each other slot reported quiet before it (three at most). A root port that takes a block of a killed slot in every cycle from k + 1 gives, when no block of another slot is ahead of them in the root queue, the tree's quiet by k + log2(2 x ``lanes``) + 4 (k + 7 at the default), plus the same one cycle for each other slot reported first. ``rh_write`` takes them in every cycle from k + 2 at the latest, because a block that waits in its skid register at k + 1 is dropped in that cycle and the port is ready again from k + 2, so with ``rh_write`` at the root the bound is up to one cycle later. This figure follows from the skid rule and has not been measured, because the tree testbench models the root port without a skid register.

The quiet is not ordered against the blocks of other slots at the root. When the killed group's last blocks or its end marker are already in the root queue or in the root node's merge network, with the next group's blocks behind them, the next group's first block can leave the root in the cycle after the slot's last block. This can be before the quiet, in its cycle or after it. When the kill finds the group still merging in the root node, the next group's blocks enter the root node's windows at k + 1 at the earliest and leave the root at k + log2(2 x ``lanes``) + 4 at the earliest.

``rh_write`` and ``rh_check`` do not see the tree's quiet. It reaches only ``rh_jobseq``, which completes the job once all eight units are quiet. Both units act on the kill itself:

- From k + 1 ``rh_write`` marks the slot's groups killed and drops the slot's root blocks until a group command of the slot is next presented. ``rh_jobseq`` withdraws the slot's commands at the kill and presents the next one only after the completion, so the drop covers every block of the killed job that the tree can still deliver. The tree's quiet is what ensures that no such block is left when the drop ends.
- ``rh_write`` takes a root block only for its current group and only while that group is live, and it skips one killed group per cycle. A block of the next group that reaches the root port before the quiet therefore waits there until the killed groups ahead of it are skipped, and it is taken for its own group. The block carries that group's slot because groups keep command order at every node input and at the root. The killed group is not yet marked in cycle k, but a block of another slot can be at the head of the root queue in that cycle only if the killed group's end marker has already been taken, so the current group is then the next one. An assertion in ``rh_write`` fails a root block taken for a group of another slot.
- Frees leave one cycle after the first write step of a block, with that block's slot and runs, and from k + 2 no free of a killed group leaves. A block of the next group frees its own entries. The killed job's entries are released by ``rh_fetch`` when its dead runs leave the leaf rings (Kills in ``rh_fetch``). A free of the killed job sent in cycle k or k + 1 does no harm, because a leaf applies a free only to a head run of the free's slot that is not killed, sets its free pointer from the sequence in the free, and moves it to the end of a dead run when that run leaves the ring.
- ``rh_check`` drops the check entries of a killed slot from k + 1 until its own quiet and takes an entry only for the slot of its loaded command. ``rh_write`` offers no check entry of a killed group after cycle k, and an entry offered before the kill stays up until ``rh_check`` takes or drops it.

Holding the next group's block at the root until the quiet would put the kill state into the root's valid path and cost root cycles at every kill, and it would protect nothing that the units above rely on.

.. list-table::
   :header-rows: 1

   * - Case
     - Order at the root
     - Outcome
   * - The killed group's last blocks are in the root queue at the kill with the next group's first block behind them, and the root port is not ready in cycles k and k + 1, as the tree testbench's random stalls give (``make test-mtree-f2l4``, mixed scenario, RTL engine, seed ``second``).
     - The slot's last block leaves at k + 2, the next group's first block at k + 3, and the quiet comes at k + 4.
     - The next group is exact. With ``rh_write`` at the root port, the slot's blocks leave one per cycle from k + 1 and the killed group's end marker is taken after them, so the next group's first block is taken for its own group.
   * - The root node is still merging the killed group, and the next group's blocks wait in its input queues.
     - The quiet comes between k + 4 and k + log2(2 x ``lanes``) + 2, plus one cycle for each other slot reported first. The next group's first block leaves at k + log2(2 x ``lanes``) + 4 or later.
     - The next group is exact. With two other slots reported first, the block can leave in the quiet's cycle.
   * - A later group of the killed job sits in the root queue behind another job's group.
     - Its blocks leave after that group's blocks, and the quiet waits for them.
     - ``rh_write`` drops them by slot.
   * - The slot is given to a new job after the completion.
     - The new job's first group command ends the drop in ``rh_write``.
     - No live block of the killed job is left in a node or in the root queue. Its blocks still queued in node input queues behind older blocks stay dead and are dropped at the head, ahead of the new job's blocks.
   * - The killed group's end marker is at the root port in cycle k.
     - ``rh_write`` can take it in cycle k and move to the next group.
     - The marker closes nothing that is written, because the group is marked killed from k + 1.

For every kill of ``make test-mtree`` the tree testbench checks that no block of the killed slot leaves the root after the tree's quiet, that the quiet comes within the first bound above, counting the other slots reported first, and that the next group is exact. It takes a block of the killed slot after the next group's first block only for a later group of the killed job, and only after the next group's end marker. One of its scenarios queues such a group behind another job's group in the root queue, and another checks the second bound with a root that takes a block in every cycle from k + 1. Assertions in ``rh_mtree`` fail a quiet while a block of the slot is at the head of the root queue, and assertions in ``rh_write`` fail a root block taken for a group of another slot and a quiet while the slot still holds a block, a burst or a check entry.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Item
     - Need
     - Plan
   * - clock
     - 2.5 ns at the slow corner
     - the node loop is one rank of 64-bit compares, a priority encode and the advance of the one-hot head pointer; wide compares elsewhere are split over stages
   * - use case 1
     - 3.6 records per cycle at the root, 200-cycle read latency
     - the read bus carries four 16-byte records per beat, so it must be 90 % busy; 12.8 KB in flight is 13 of the 32 bursts
   * - use case 2
     - 1.0 record per cycle with every prefix tied
     - requests settle up to three blocks per input and overlap the node's steps, 1.58 records per cycle at the root by the read budget of the word ports (Budget at use case 2)
   * - use case 3
     - at most 256 idle write cycles between jobs
     - the next job's runs are buffered behind the current job's end markers and the tree does not flush
   * - use case 4
     - abort acknowledged within 4,096 cycles
     - ``rh_fetch`` quiet four cycles after the kill once its last read request is taken, the job completed two cycles after the last AR of the slot is sent, at most 16 write bursts drain, and so do, mid-gather, up to 32 read bursts of ``rh_gather`` and, mid-extraction, the read bursts of ``rh_extract`` in flight (at most 8 KiB)

Storage
-------

.. list-table::
   :header-rows: 1

   * - Memory
     - Size at the default
     - Ports
   * - run generation halves
     - 2 x 64 KiB
     - one port each
   * - run generation cascade stores
     - 2 x (256 + 512 + 1,024 + 2,048 + 4,096) bytes, 15.5 KiB, of which the 3.5 KiB of stages 0 to 2 are flops
     - one write, one read
   * - run writer burst buffer
     - two 1 KiB bursts and their strobes, 2.25 KiB
     - one write, one read
   * - run generation registers (input, group assembly, sort network, groups, windows, leaf queues)
     - 214 records and 80 words, about 10 KiB at ``max_key`` 40
     - registers
   * - stream buffers
     - ``fan_in`` x 4 KiB in eight word banks each
     - one write, one read per bank
   * - leaf record queues
     - ``fan_in`` x ``lanes`` queues of 64 x 73 bits (a prefix and a sequence), 598,016 bits
     - one write, one read
   * - gather reorder buffer
     - 32 x 1 KiB
     - one write, one read

Every array sits behind ``rh_ram_1r1w`` (one write port and one read port) or ``rh_ram_1p`` (one port that either reads or writes). Read data are registered and appear in the cycle after the read. In the flop arrays and the macro models they are then held until the next read, and a write through ``rh_ram_1p`` leaves them unchanged. A read of ``rh_ram_1r1w`` at the address written in the same cycle returns the old word. The cascade banks of run generation below 4,096 bits are the exception: they are rows of flops behind clock gates in ``rh_rungen_bank``, with the same registered read, and the stage never reads a granule in the cycle it is written.

Simulation builds keep every array in flops. With ``RH_ASAP7_MACROS`` defined, as synthesis defines it, both wrappers take one macro type and its tiling in depth and width from one function, ``rh_pkg::rh_ram_plan``, at elaboration. For ``rh_ram_1r1w`` it chooses among the platform's register files (``fakeregfile_128x64``, ``fakeregfile_64x64`` and ``fakeregfile_32x46``) and for ``rh_ram_1p`` among its fifteen one-port RAMs (the ``fakeram7_*`` and ``fakeram_*`` macros, which have no write mask). Of the macros whose tiling holds at most 1.25 times the array's bits, the one with the fewest macro bits is taken, and of equals the one with the fewest macros. An array that no macro fits within that rule stays in flops if it holds at most 4,096 bits, the largest flop memory that the flow accepts (``SYNTH_MEMORY_MAX_BITS``). A larger one takes the macro with the fewest bits all the same, because synthesis would refuse it in flops. The upper address bits select the depth tile, and a tile index registered with the read selects its read data. The width tiles of a depth tile share its address and enables, and the spare bits of the last width tile are written as zeros and never read.

The Liberty views of the macros do not say what the read data do between reads, so that hold is an assumption of the models in ``syn/models``, and a unit that must keep read data past the next cycle should register them or read the word again. ``make test-common`` builds both wrappers with the models at 30 shapes, checks each pick against the expected macro and tiling, and compares every read with a reference array over random traffic.

The arrays at the default build, and the choice of each, are listed below. Ratios are macro bits over the bits kept in those macros.

.. list-table::
   :header-rows: 1

   * - Unit
     - Array
     - Instances
     - Width x depth
     - Choice
     - Tiles, depth x width
     - Ratio
   * - ``rh_extract``
     - header burst queue
     - 1
     - 25 x 128
     - flops
     -
     -
   * - ``rh_extract``
     - header beat queue
     - 1
     - 530 x 128
     - ``fakeregfile_32x46``
     - 4 x 12
     - 1.042
   * - ``rh_rungen``
     - cascade stores of stages 0, 1 and 2, per bank
     - 8 each
     - 128 x 4, 128 x 8, 128 x 16
     - flops
     -
     -
   * - ``rh_rungen``
     - cascade stores of stage 3, per bank
     - 8
     - 128 x 32
     - ``fakeregfile_32x46``
     - 1 x 3
     - 1.078
   * - ``rh_rungen``
     - cascade stores of stage 4, per bank
     - 8
     - 128 x 64
     - ``fakeregfile_64x64``
     - 1 x 2
     - 1.000
   * - ``rh_rungen``
     - halves, per bank
     - 8
     - 128 x 1,024
     - ``fakeram_256x128``
     - 4 x 1
     - 1.000
   * - ``rh_rungen``
     - run writer burst buffer
     - 1
     - 576 x 32
     - ``fakeregfile_32x46``
     - 1 x 13
     - 1.038
   * - ``rh_fetch``
     - stream buffer word banks
     - 256
     - 64 x 64
     - ``fakeregfile_64x64``
     - 1 x 1
     - 1.000
   * - ``rh_fetch``
     - leaf record queues, per lane
     - 128
     - 73 x 64
     - ``fakeregfile_32x46``
     - 2 x 2
     - 1.260
   * - ``rh_write``
     - beat buffer
     - 1
     - 528 x 32
     - ``fakeregfile_32x46``
     - 1 x 12
     - 1.045
   * - ``rh_gather``
     - index queue
     - 1
     - 512 x 32
     - ``fakeregfile_32x46``
     - 1 x 12
     - 1.078
   * - ``rh_gather``
     - reorder buffer
     - 1
     - 512 x 512
     - ``fakeregfile_128x64``
     - 4 x 8
     - 1.000
   * - ``rh_gather``
     - write beat queue
     - 1
     - 577 x 64
     - ``fakeregfile_32x46``
     - 2 x 13
     - 1.036

Per unit at the default build:

.. list-table::
   :header-rows: 1

   * - Unit
     - Macros
     - Macro bits
     - Bits kept in macros
     - Ratio
     - Bits in flop arrays
   * - ``rh_extract``
     - 48
     - 70,656
     - 67,840
     - 1.042
     - 3,200
   * - ``rh_rungen``
     - 85
     - 1,168,576
     - 1,165,312
     - 1.003
     - 28,672
   * - ``rh_fetch``
     - 768
     - 1,802,240
     - 1,646,592
     - 1.095
     - 0
   * - ``rh_write``
     - 12
     - 17,664
     - 16,896
     - 1.045
     - 0
   * - ``rh_gather``
     - 70
     - 318,080
     - 315,456
     - 1.008
     - 0

The other units hold no array behind the wrappers. A leaf record queue has as many rows as the stream buffer, because every queue row starts with a record whose first beat is still in the buffer. Its 73 x 64 bits per lane at the default (4,672 bits) fit no register file within the rule and are past 4,096 bits, so each takes ``fakeregfile_32x46`` at 2 x 2 tiles, 1.26 times its bits. With the queues ``rh_fetch`` holds 1,802,240 macro bits for 1,646,592 kept, 1.09 times, as ``make syn-unit-synth-rh_fetch`` confirms on 2c39ec7.

Clock gates
~~~~~~~~~~~

``rh_gated_reg`` is the only wrapper for clock gating. It is a register of a parameter type (``T``) with an enable (``enable_i``), data in and out and no reset. In the macro build it places the platform's integrated clock gate (``ICGx1_ASAP7_75t_R``) in front of plain flops. Everywhere else, in simulation, lint and the proofs, it is an enable flop, so no testbench or proof sees a gated clock.

It is used for wide data that are written in one cycle and then held for many: the 7 rows of each input store, the entries of each node input FIFO (6 at the default) and the two halves of a node's request register, 28 gates per node at the default, and in run generation the cascade stores of stages 0 to 2, the windows, the group registers, the group assembly and the queues, 462 gates at the default. In ``rh_tiebreak`` the word registers of every context, the request registers and the reply registers are written through it, 272 gates at the default. The FIFOs of the node and of run generation are ``rh_fifo`` with ``GatedEntries`` set (``rh_fifo_gated``), which writes each entry in place through its own gate and shares the pointer and count logic of the plain FIFO. A gated flop needs no hold path, so a stored bit costs about 1.75 cells instead of 3.78 (the rates of a node input FIFO at the default), and without the gates the node would come to about 65,000 cells by that count, over its target of 50,000. Control state is never placed behind it, because the wrapper has no reset.

The platform's dont-use list names the integrated gates, which keeps synthesis from choosing one on its own but leaves the instances of the wrapper in place, so the flow needs no setting for them. The gate-level cell models include the integrated gate from its state table, and the node netlist with its gates passes the two-way tree testbench (``make gate-unit-tb GATE_TB_UNIT=rh_mtree_node``).
