Design review
=============

The plan was reviewed before design work by reviewers who had not written it and who worked concrete cases through it. A second review of the plan later added the cases S1 to S6, a review of the redesigned run generation added G1 to G6, a review of the point at which a job enters a slot and of the completion ring stop added H1 to H8, a review of the registered kill and key ports, the two-cycle sort levels and the register account of run generation added J1 to J5, a review of the planned rework of the tie path, the stream-buffer ports and the merge node (Rhine-MSE architecture, Word banks and read ports, Tie path and Merge node input store) added K1 to K9, a review of the area rework of run generation added L1 to L3, and a review of the registered word grant path of ``rh_fetch`` (Rhine-MSE architecture, Word banks and read ports) added P1 to P5, a review of the leaf output design of ``rh_fetch`` added N1 to N5, a review of the abort of ``rh_fetch`` that does not wait for its read bursts added Q1 to Q5, and a review of the order of the merge tree's quiet against the next group's blocks (Rhine-MSE architecture, Quiet of the merge tree) added U1 to U6, and a review of the text that settles the refusal of an engine read on a bank pair held by a write read (Rhine-MSE architecture, Word banks and read ports) added W1 and W2, and a review of the report of a bus error when its response arrives (Rhine-MSE architecture, Errors and abort, Kills in ``rh_fetch``, Group queue and kills and the run writer) added E1 to E8, and a review of the flops placed on the paths that ran from an input port of a unit to one of its outputs (Rhine-MSE architecture, Memory traffic, Kills in ``rh_gather``, Group queue and kills, Quiet of the merge tree, Merge cascade, Merge phase and Write granule reads) added V1 to V14, a review of the ``rh_extract`` abort that no longer waits for the previous job's extraction (Rhine-MSE architecture, Extraction, Kills) added RX1 to RX4, and a review of the run generation abort that no longer waits for the previous job's work (Rhine-MSE architecture, Run generation, Kills in ``rh_rungen``) added RG1 to RG5. Each row gives the failing case, its severity, the fix or the reason for none, and the test or run that covers it. The covering tests are listed in the verification manual (Rhine-MSE verification). Where a covering test does not pass yet, the known-issues list in the README says so.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The node loop held the whole merge network (three levels of 70-bit compares, about 4.4 ns), so the root gave at most 2 records per cycle.
     - high
     - Merge-path select (A[i] against B[lanes-1-i]) in the loop, network pipelined outside it.
     - use case 1 rate (``make measure``), node unit test (``make test-mtree``), node proof (``make formal``)
   * - R2
     - Equal keys in one run lost their order when the network compared only prefix and run id, and the writer freed an entry before joining it.
     - high
     - Tree records carry a sequence (buffer position and wrap bit). One total order everywhere.
     - duplicates across a buffer wrap (``make test-mtree``), heavy duplicates at the top (``make test-top``)
   * - R3
     - Exact windows against full-beat requests faulted legal jobs (5 records give a 20-byte index window and a 64-byte beat).
     - high
     - Windows rounded outward to beats, exact write strobes, guard range formula in ``doc/interface.rst``.
     - counts 1 to 17 with unaligned bases (``make test-jobseq``, ``make test-top``), strobe monitor in the testbench
   * - R4
     - The next job's buffers waited for the current job's frees, giving about 290 idle write cycles at a changeover.
     - medium
     - A leaf starts the next group's run once its current run's last burst is issued. Adoption is per stream. The writer opens a group with a short burst.
     - use case 3 (``make measure``), missed and listed
   * - R5
     - A write rejected after queuing still sent its W beats, which memory paired with the next AW.
     - high
     - The guard acts at the grant, before the AW-order queue. Rejected beats are discarded locally.
     - out-of-window burst followed by another client's burst (``make test-host``)
   * - R6
     - After an abort of a merging job nobody freed its stream-buffer entries, so the next job's runs never loaded.
     - high
     - Units drop the slot's records and report quiet. ``rh_fetch`` then releases the slot's entries. Frees carry slot and position.
     - ``abort_mid_pass``, ``abort_behind_end_marker`` (``make test-top``)
   * - R7
     - An abort in the cycle of a completion either killed the job that reused the slot or gave one tag two completions.
     - high
     - Abort by tag, matched in the step that commits completions. An unmatched abort sets a status bit.
     - abort timing sweep (``make test-jobseq``)
   * - R8
     - READY outputs held high in reset, and stale beats after reset could match new requests.
     - medium
     - All VALID and READY outputs low in reset. The memory system is reset with the block. The reset procedure waits for the idle bit.
     - reset in mid-traffic with an access in the first cycle after it (``make test-top``), top-level assertion
   * - R9
     - A tie request at a job's last step reached into the next job's block and read it with the wrong record format.
     - high
     - A tie request covers only the node's two windows, which never cross an end marker. Engines cache nothing across requests.
     - changeover with both jobs prefix-tied and different key lengths (``make test-mtree``, ``make test-top``)
   * - R10
     - Use case 2 needed ten word reads per cycle against eight, giving 0.5 to 0.8 records per cycle.
     - high
     - Whole-suffix row reads and level priority. The rate with one step per request is measured and listed if short.
     - use case 2 rate (``make measure``), missed and listed
   * - R11
     - The stream-buffer bound omitted pipeline registers (108 records of 48 bytes exceed 4 KiB).
     - medium
     - Recounted on the stalled tree, where pipelines drain and each waiting input holds fewer than ``lanes`` records. Bursts go down to one beat.
     - one run holding the smallest keys at 32/4 and 64/8 (``make test-fetch``), refill bound proof (``make formal``)
   * - R12
     - Binary ping-pong run generation gave 0.44 records per cycle and bursty writes.
     - high
     - Four-way merging in a premerge and two block-merge stages, with the last pass overlapped with the next fill.
     - run generation rate (``make test-rungen``)
   * - R13
     - ``rh_mtree`` is about 186,000 cells at the default, past the layout ceiling.
     - medium
     - Layout per unit at the default where it fits, otherwise the merge node at the default and the unit at a reduced size.
     - ``make synth``, ``make pnr``
   * - S1
     - Prefix ties that the select does not compare (A0 against B0 when k = 3) reached the network without ranks and came out by run id. Ties inside one input were swapped by run id.
     - high
     - The node checks every A-B pair for a prefix tie and requests ranks on any. Records of one input keep their window order.
     - both review cases as directed node tests (``make test-mtree``)
   * - S2
     - A tie request that waited for the next block let a stalled node hold 15 records of one run, 4,320 bytes at 64/8 with 48-byte records.
     - medium
     - A request needs only the two windows and settles one step.
     - one run holding the smallest 40-byte keys at 64/8 (``make test-fetch``)
   * - S3
     - Four engines serving one request at a time cannot reach 1.0 record per cycle when every prefix ties.
     - high
     - Requests of three blocks per input settle every output the records allow, and four engines with two contexts each serve them (rows T1 to T5).
     - use case 2 rate (``make measure``)
   * - S4
     - Aborting a job whose records wait behind another job's end marker in a tree FIFO waits for the older job.
     - high
     - Every stream buffer drops the killed slot's blocks where they are queued. In a tree window queue they stop holding the slot at the kill and are dropped at the head, so the tree reports quiet without waiting for older jobs. A killed group in ``rh_write`` keeps its place in the group queue but holds its slot only until its own bursts are answered. A killed group in ``rh_fetch`` keeps its place and its burst count but does not hold its slot, and a killed run in a leaf holds it only while it is still being issued, wherever it sits in the ring, so the quiet of ``rh_fetch`` waits for none of the slot's read bursts (rows Q1 to Q5).
     - ``abort_behind_end_marker``, ``abort_queued_behind_pass``, ``abort_tied_queued_behind_tied_pass`` and ``abort_gather_queued_behind_gather`` (``make test-top``), ``abort_queued_behind_long_pass`` (``make regress``), the kill-behind scenarios of ``make test-fetch`` and ``make test-write``, the kills of ``make test-fetch`` whose bursts the memory holds for 20,000 cycles (``fetch_f8_l4_kill_held``, ``fetch_f16_l2_kill_held``), the queued-group kill of ``make test-mtree``
   * - S5
     - Software that resets the block after the last completion can leave AXI transactions outstanding.
     - medium
     - STATUS bit 0 (idle) covers pending and outstanding transactions. The reset procedure disables the rings, aborts, and waits for idle.
     - reset in traffic with the memory reset, and ``reset_procedure_idle``, the full procedure with the memory running (``make test-top``)
   * - S6
     - Run generation with one 64 KiB half filling only during the last pass reaches about 0.57 records per cycle.
     - medium
     - The merge passes that read and write the halves are gone. Sorted 16-record blocks are merged by a cascade of streaming two-way stages while they arrive, each half receives a run as at most eight blocks, and one eight-way pass drains it while the other half fills.
     - run generation rates, eight runs of each record size (``make test-rungen``)
   * - G1
     - Eight 4,096-record runs of 16-byte records: every stage moves one record per cycle, and a half changes hands twice per run, so the steady state stays just under one record per cycle and the rate from the first key is about 0.87.
     - high
     - None in this design, two-record stages are needed in the cascade, the half ports and the drain. Measured at LANES 4: 0.994 records per cycle in the steady state of eight runs and 0.870 from the first key. The miss is listed.
     - steady-state rate of eight runs of 16-byte records (``make test-rungen``), listed in the known issues
   * - G2
     - A kill of a job whose run is being drained, with the job's next run filling the other half and another job's run behind: the fill frees both halves, the next job claims the drained half, and the drain frees it again under the new run.
     - high
     - The fill frees only a half that it is filling or that waits full. A half being drained is freed only by its leaves, and the leaves never start on a half whose slot is killed in that cycle.
     - kills swept over the start of a drain and during it, with another job's run right behind (``make test-rungen``)
   * - G3
     - Counting registers, record storage beside the halves is 15.5 KiB of RAM and about 8.1 KiB of registers, past 16 KiB in all.
     - medium
     - The limit is read as RAM beside the halves, which the stores meet. The registers are listed in the architecture's storage table.
     - storage table in the architecture; the area of ``make synth`` when it has run
   * - G4
     - Runs of 16 or 32 records of 48-byte records: a half was freed only after the root's end marker, so every run paid the tree's latency and fell below extraction's 0.80 records per cycle.
     - medium
     - A half is freed when every leaf has queued its end marker, end markers need no read, and each leaf starts its block of the next run as soon as it has queued the previous end marker. The tag table has eight entries, so short runs do not wait for a tag while the cascade holds several of them.
     - rates of 16- and 32-record runs of 32- and 48-byte records (``make test-rungen``)
   * - G5
     - Runs of 16 records: a tag released at the half fill is reused while its run waits in a half, so a drain that looked up the address by tag would write the run elsewhere.
     - low
     - The half latches slot, record size, run address and job-last flag when it is claimed, and the drain and the run writer use that copy.
     - 16-record runs across a change of record size with a kill while several runs are in flight (``make test-rungen``)
   * - G6
     - A kill while a group is being assembled, or in the cycle of a run's last group, was not specified.
     - low
     - A group being assembled is dropped. A run that has sent a group but not its last is closed with one pad record marked as its end, and no closing group follows a run that has ended.
     - kills at every beat of a group, some in the beat that ends a run, each with another job behind (``make test-rungen``)
   * - H1
     - Software disables a ring and writes HEAD while a descriptor that has been read waits for acceptance. The job runs anyway, HEAD never passes it or skips the next entry, and ABORT and the reset procedure miss it.
     - high
     - STATUS bits 9 and 10 are set from the start of a descriptor read until its acceptance or failed read, and the ring's BASE, SIZE and HEAD ignore writes meanwhile. The reset procedure waits for both bits to clear before it reads HEAD.
     - HEAD, SIZE and BASE written while a descriptor waits (``make test-host``)
   * - H2
     - The text allowed a read of the next descriptor while one waits, so a failed read could leave HEAD behind a job and step 1 of the reset procedure could leave two jobs.
     - low
     - A descriptor read starts only after the previous descriptor has been accepted or its read has failed.
     - one read during a 100-cycle wait with three entries queued (``make test-host``)
   * - H3
     - With every completion write failing, the stopped completion ring kept its entry and the slots of finished jobs, so the reset procedure never reached idle.
     - high
     - A stopped completion ring takes BASE, SIZE, HEAD and TAIL writes, and the held entry goes to the new ring base plus TAIL x 32 once CTRL bit 2 is set again. The reset procedure says how to move the ring.
     - held entry sent to a moved ring (``make test-host``), ``reset_procedure_failing_completion`` (``make test-top``)
   * - H4
     - Commit was not defined, so the slot state and the outcome of an ABORT during a failing completion write were open.
     - medium
     - A completion is committed when its entry is handed to the completion writer, which frees the slot. An ABORT of a committed job misses.
     - ABORT swept around the commit (``make test-jobseq``)
   * - H5
     - CRING_TAIL written after CTRL bit 2 was cleared while an entry was being sent again, so the entry landed at the old place and TAIL moved from the new value.
     - medium
     - CRING_BASE, CRING_SIZE and CRING_TAIL ignore writes while a write attempt is in progress, which STATUS bit 11 shows.
     - CRING_TAIL and CRING_BASE written during retries with the ring disabled (``make test-host``)
   * - H6
     - An ABORT of a descriptor that fails validation had no stated outcome.
     - low
     - An ABORT matched before the commit gives ABORTED, refused descriptors included.
     - ABORT swept around the acceptance of a legal and a refused descriptor (``make test-jobseq``)
   * - H7
     - An ABORT whose write response came one cycle before the commit read as a hit in the Abort section and as a miss in the table of concurrent events.
     - low
     - An ABORT is matched in the cycle after the edge that raises its write response, and a completion committed in that cycle wins.
     - ABORT swept around the commit (``make test-jobseq``)
   * - H8
     - A descriptor read decided in the cycle of the CTRL write that disables the ring reaches the AXI port after the write response.
     - low
     - The reset procedure says that no read starts after the edge of the write response, and that the request of one started before can follow it.
     - ``descriptor_read_ctrl_race`` (``make test-top``), at the distances between the two write responses that the register port allows
   * - T1
     - The tie path budget counted 14.1 settled records per full request of 2 x 8 items. The expected count is 12.9, and with staging of 16 the root gave 1.03 to 1.24 records per cycle at 10 to 12-cycle round trips.
     - medium
     - Requests of 3 x ``lanes`` records per input (20.1 settled on average) and staging of 2 x ``w`` + ``lanes`` - 1. Nodes wait for ``w`` unsettled records per input unless they would stall. Budget tables recomputed.
     - use case 2 rate (``make measure``), tied rate of the 8-way tree (``make test-mtree``)
   * - T2
     - A step that ignored ranks in the cycle in which a request was raised took records of that request, and the reply then ranked records that were never in it.
     - high
     - Such a step is allowed only with no request outstanding or raised in that cycle. Settled records sort before all others in the compare key, so a step with a request outstanding takes only settled records.
     - node assertion that no step takes an item of an outstanding request, directed case ``review t2`` (``make test-mtree``)
   * - T3
     - Unsettled items that took a rank could sort behind fresh records of the same input, so a window reached the merge network out of order.
     - high
     - Only settled items take a rank. Unsettled records order by prefix and window position.
     - node assertion that both windows are sorted by the compare key at every step, directed case ``review t3`` (``make test-mtree``)
   * - T4
     - A reply loaded in the cycle of a kill could reach a node that had started a new group and raised a new request.
     - low
     - A kill blocks the reply load in its own cycle. Replies carry the slot and a request tag that the node checks.
     - kill swept over each cycle of a root round trip with the next group queued (``make test-mtree``)
   * - T5
     - The rules did not say whether windows and requests count records behind the current group's end marker.
     - low
     - Stated in the architecture. The staging takes no block past an end marker until the group closes.
     - back-to-back groups of different key lengths with the root stalled 70 % of the time (``make test-mtree``)
   * - J1
     - ``lanes`` 4, a run of 4,096 records, the front waiting for a credit with the run's last two beats in the input registers, and a kill of the slot at cycle t. At t + 1 the unit drops the group being assembled and queues a closing group, but the text drops neither queued beat, so they later send the run's last group and the run ends twice. The quiet waits only for the half fill, the drain and the run writer, so it can come at t + 2 with the beats still queued, and they can join the next job's first run in the reused slot.
     - medium
     - The text must say that, from the cycle in which the unit acts on a kill, beats of the slot leave the input registers and are dropped, and that beats and commands of a slot waiting in the unit hold its quiet. It should also say that the two input registers form one two-entry queue that a beat passes in one cycle.
     - ``rungen_kill_queued_last_beats``, a kill with the run's last beats queued at the input and the next job in the same slot behind (``make test-rungen``, ``lanes`` 2, 4 and 8)
   * - J2
     - ``lanes`` 8, a job of 24 records with beats in consecutive cycles. A full group is sent at cycle c and the partial last group at c + 1. The same happens at any ``lanes`` when a job of at most ``lanes`` records follows another job's last group, and when a kill's closing group follows a group sent in the kill's own cycle. The text derives the spacing from the rate, and the second group would reach level 0 in the swap cycle of the first.
     - medium
     - The text must state that in the cycle after the front sends a group or a closing group it sends none and takes no key beat. A full group then takes three cycles at ``lanes`` 8 and five at ``lanes`` 4, still above the one record per cycle of the cut.
     - short runs and odd counts at ``lanes`` 4 and 8, where the spacing cycle holds back a group, with the sort network's assertion against a group sent while its serializer is busy (``make test-rungen``)
   * - J3
     - The run writer presents a request for a slot at cycle t - 1, the write multiplexer does not take it, and the slot is killed at t. The text says that the writer starts no write burst of the slot at t, which withdraws a presented request before it is taken and breaks the handshake rule.
     - low
     - A request already presented stays up until it is taken, its burst is written in full and its response is taken before the quiet. Only bursts not yet presented are dropped.
     - ``rungen_kill_refused_request``, a kill in the cycle after a refused write request with ready held low for several cycles (``make test-rungen``, ``lanes`` 2, 4 and 8)
   * - J4
     - The register account gives 15,930 bits for 45 cascade records and 33,630 bits for 95 drain records, 354 bits a record against the 353 stated for ``max_key`` 40. The run writer's budget row waits for a whole 1 KiB burst, but the account holds ten 16-byte granules in the writer, and the burst buffer is in neither the account nor the storage table.
     - low
     - Give the bits a record carries in the cascade and the drain, and list the writer's burst buffer in the storage table.
     - no test, a text correction
   * - J5
     - Row G3 counts 15.5 KiB of RAM and about 8.1 KiB of registers beside the halves. With the stores of stages 0 to 3 in flops and the new account, about 8 KiB of RAM and 24.5 KiB of flops (about 17 KiB of record registers and 7.5 KiB of stores) sit beside the halves, so the figures of G3 no longer hold.
     - low
     - Restate G3 with the new figures. The flop count is then measured against the area of ``make syn-unit-synth-rh_rungen``.
     - the area of ``make syn-unit-synth-rh_rungen`` when it has run on the changed design

The rows K1 to K9 were worked on the rework before its RTL, with a bank model of the engine and write ports written for the review and run outside the project. The rework is built, and every test that the rows name exists.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K1
     - An engine port presents a word read, ``rh_fetch`` grants it in the same cycle, and the port picks its next read from that grant. One path therefore runs from the pending flags of a port's seven slots through its level pick and address, into ``rh_fetch`` through the leaf decode, the class picks, the check against write reads and the chain of four leaf outputs, and back to the slot's pending flag. No unit run times it, because the SDC gives every port 750 ps outside the unit, so ``rh_tiebreak`` may drive the request at 1,700 ps and ``rh_fetch`` may take 950 ps to the grant, against 2,450 ps for the whole loop. ``rh_fetch`` already takes 731 ps between these ports for the simpler grant of two sub-banks. If the request is registered at ``rh_fetch`` instead, every word step takes one cycle more, and the root round trip is 14 cycles without conflicts and 16.4 with them, so the root settles 1.23 records per cycle, below the 1.25 of the budget.
     - high
     - Each engine port writes its reads into a request buffer in ``rh_fetch`` (one entry for the root, two in order for other nodes) and writes none without a free entry, so the loop from buffer to grant stays inside ``rh_fetch``. A leaf output picks among the root entries and the oldest other entries, the root's first, and the word returns with its slot tag. Buffered reads of a killed context are granted and dropped like those in flight, and the context is freed once it has none of either. To close the budget the root context keeps two words per slot and presents the read of the next word of an item as soon as a register of the slot and the port's root entry are free, without waiting for the compare. Its round trip is then 11 cycles without conflicts and 12.8 with them, 1.58 records per cycle. The other contexts keep one word per slot and take five cycles a word step. A second five-level model with these rules and the bank map of K5 gives the root 1.58 records per cycle, 7.4 of the 8 contexts busy, and mean request times of 24, 27, 35 and 90 cycles at levels 1 to 4 against the 32, 64, 129 and 258 they may take. For the same-cycle design it gives 1.41 at the root, 7.7 contexts busy and 200 cycles at level 4, and both saturate at 1.1 times the budget's request rate, so the contexts are the smallest margin of the budget. Corrected in the rework.
     - the loop from a port's request buffer through the bank grants (``make syn-unit-synth-rh_fetch`` and ``make synth``), which misses 400 MHz before placement by 1,272.7 ps on 2c39ec7 (Synthesis and layout, Known issues), the root reply 10 cycles after acceptance on free banks and a kill while the root's reads wait in the request buffers (``word_port``, ``make test-mtree``, against the testbench's model of the word ports), buffered engine reads answered once the write reads stop (``port_priority``, ``make test-fetch``), use case 2 (``make measure``), ``suffix_port_progress`` (``make test-top``)
   * - K2
     - The node rows, the node queue entries and the engine slots are written through clock gates, and the estimates price their bits at 1.75 cells instead of 3.78. The platform's dont-use list (``ICG*``) is passed to ABC, the flop mapping and the resizer (read in the flow scripts, not run), so it keeps them from choosing the cell but leaves an instance in place. The wrapper therefore needs no flow setting, and the platform configuration, read after the unit's, would override a plain one. The gate-level checks cannot run on such a netlist, because the cell models that ``make gate`` generates leave out every cell described by a state table, and the ICG cells are. Without the gates ``rh_tiebreak`` comes to about 217,000 cells and ``rh_mtree_node`` to about 65,000, over both targets.
     - medium
     - ``rh_gated_reg``, a register of a parameter type with an enable, instantiates ``ICGx1_ASAP7_75t_R`` in front of its flops in the macro build and is an enable flop in simulation and in the proofs. The dont-use list stays as it is. The cell model generator models the integrated clock gate from its state table, so a netlist with gates can be simulated. Corrected in the rework for the node.
     - ``make gate-cells`` (the ten clock gates against the vendor models), ``make gate-unit-tb GATE_TB_UNIT=rh_mtree_node`` (the node netlist with 28 ``ICGx1`` in the tree testbench), the ICG count in the cell reports of ``make syn-unit-synth-rh_mtree_node`` and ``make syn-unit-synth-rh_tiebreak`` (272 in the engines). ``make gate`` on a small build with clock gates has not been run
   * - K3
     - At the default the word ports, leaf outputs, write selects and the request buffers of K1 take about 199,000 cells, 49,000 over their share, and the rest of ``rh_fetch`` stays as built at about 496,000 cells (612,000 less the old grants and the per-leaf beat registers). The unit comes to about 695,000 cells against its target of 350,000. The output stages (about 168,000) and the leaf state (about 193,000) are not redesigned.
     - medium
     - None in this rework. Writing the output stage blocks through a clock gate saves about 84,000 cells. The leaf state and output stages need a design of their own before the target can be met. Open point, and the miss stays listed until then.
     - ``make syn-unit-synth-rh_fetch``, 1,095,861 cells on 2c39ec7, listed in the known issues
   * - K4
     - The estimate of ``rh_tiebreak`` leaves out the selects of the end words into the end compares (2,396 cells), the byte masks of the last word (3,072), the read-needed terms of the pair flags (768) and the enables of the slot gates (1,120), and the fix of K1 adds the root context's second word registers with their array inputs (4,933). The unit then comes to about 178,000 cells with the 128-cell pair and about 198,000 with the 164-cell pair, 1 % under the target.
     - low
     - Rows added to the estimate. The target holds only with the clock gates of K2, and with the larger pair by a margin that only synthesis can confirm.
     - ``make syn-unit-synth-rh_tiebreak``, 151,045 cells on 5327042
   * - K5
     - With the skew of two words per entry, granules g and g + 3 of one leaf collide across an entry boundary, and a block's reads wait for the block before it, so one refused read holds up its block. Blocks of 48-byte records in which half of the successive records come from one run read at 1.00 records per cycle, and blocks drawn from two runs at 1.01, against the 1.33 of the rate table and the 1.25 of the budget. 32-byte records give 1.50 to 1.65 in the same cases, and one run of 16-byte records that starts inside an entry gives 2.0.
     - medium
     - Word w lies in entry e = w div 8 of bank 2 x (g mod 4) + (h xor (e mod 2)), with granule g = w div 2 and half h = w mod 2. Four consecutive granules then lie in four bank pairs, and the reads of one leaf in one cycle are always consecutive granules of one run, so at ``lanes`` 2 and 4 no write read is refused and the rate table holds for any mix of runs. The swap of the two halves by entry parity still spreads a key word of consecutive records over four banks, and the bank model gives the root 2.15 and 1.95 issue cycles against 2.08 and 1.95 with the skew. In the five-level model of K1 it lowers the mean request time at level 4 from 194 to 90 cycles. At ``lanes`` 8 reads can still collide across rows, and ``write_bound`` keeps its form there. Corrected in the rework.
     - ``write_bound`` in ``rh_fetch_bank`` (``lanes`` 2 and 4) and ``rh_fetch_granule_port`` (``lanes`` 8), the directed case ``granule_map`` (``fetch_f8_l2_granule_map`` and ``fetch_f8_l4_granule_map``, ``make test-fetch``) with blocks of each record size from one run at every start granule and from two alternating runs, every write read granted in its first cycle at ``lanes`` 2 and 4, and the read rates of ``write_l4`` (``make test-write``)
   * - K6
     - With prefixes tied in groups of four the end prefixes of a request nearly always differ, so step 1 reads word 1 of every item in vain and the request takes three word steps, 16 cycles at the root without conflicts and about 19 with them. At 20 settled records a request that is about 1.06 records per cycle, where the current RTL gives 1.66 (``make measure``). The figure is reported, not required, but the text gave only the 16 cycles.
     - low
     - Open point. A reply bit with the result of the end-prefix compare, kept by the node and returned with its next request, would let step 1 read word 0 of every item when the node's previous request had unequal end prefixes. The hint would change the order of the reads and never a result. The text now gives the rate with conflicts.
     - the rate with ties in groups of four (``make measure``, reported), and if the hint is adopted a directed engine case with the hint wrong both ways
   * - K7
     - The slot map holds at the default only. At ``lanes`` 8 a context has 2 x 24 + 4 = 52 slots on 32 ports, so slots 16 and 48 of context 0 both use port 16, against the rule that the slots of a context lie on different ports. At ``lanes`` 2 a context has 16 slots, and by (i + 28 x c) mod 32 contexts 0 and 1 share ports 0 to 11 while ports 16 to 27 serve context 0 alone.
     - low
     - A context has S = 2 x ``w`` + 4 slots, slot i of context c uses port (i + S x c) mod 32, and a port serves up to ceil(8 x S / 32) slots (4, 7 and 13). Slots of one context that share a port are read in turn. The arrays hold ``w`` x ``w`` pairs (36, 144 and 576). Corrected in the rework.
     - ``word_port`` at ``lanes`` 8, with two slots of one context on one port, and the 8-way trees with ``rh_tiebreak`` at ``lanes`` 2 and 8 (``make test-mtree``), the short case list at 64/8/40 and 64/2/16 (``make test-range``)
   * - K8
     - The budget takes the supply of each level as what the levels above it leave, because every port and every leaf output would serve the higher level first. A leaf output serves the root first and then the lowest port number, so at one leaf a level-4 read on port 3 is granted before a level-1 read on port 7 of the same class.
     - low
     - The text now says that the leaf outputs rank only the root first, so the supply column is an upper bound below the root. A level compare at the outputs would lengthen the grant path of K1, so the rule stays.
     - use case 2 (``make measure``), the tied rate of the 8-way tree (``make test-mtree``)
   * - K9
     - The storage text says that the 768 register files of the stream buffers today become 256. The 768 macros of the last ``make syn-unit-synth-rh_fetch`` are all ``fakeregfile_128x64``, 512 for the stream buffers (16 per leaf) and 256 for the record queues, which the current RAM wrapper would place on 768 ``fakeregfile_32x46``.
     - low
     - Corrected in the rework.
     - no test, a text correction

The rows L1 to L3 were worked after the RTL of the area rework of run generation had been written, so they review the change after the fact. The rework writes the cascade banks of stages 0 to 2, the windows, the group registers, the group assembly and the queues through clock gates, registers the sort network after every second level, keeps two group registers and two credits in the cut, gives each window three slice compares and rotates each key beat by the fill count. The cases were worked against the run generation section of the architecture and the RTL, and the rates were run with ``make test-rungen`` at LANES 2, 4 and 8 on the unit as built and at LANES 4 on the unit before the rework.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - LANES 4, eight runs of 16-byte records at full key speed, both credits held and the closing beat of group N + 2 waiting for one. The cut takes the last record of group N at cycle r. The credit counter frees the credit at r + 1, group N + 2 enters the serializer in that cycle, its last word leaves the network at r + 12, and the cut takes its first record at r + 13, while group N + 1 is cut from r + 1 to r + 16. The loop is 13 cycles, not the 11 that the text sets against 16, so it stays hidden only behind a group of at least 12 records, with four cycles to spare. No test guards that slack. A copy with the credit deliberately returned five cycles later left the cut without a group for one cycle in every second group and lowered the steady rates of the eight full runs to 0.9695 at every record size. Its only errors in ``make test-rungen-lanes4`` came from the check added below, and by their rules the rates give a known miss for 16 bytes and pass against 0.80 for 32 and 48 bytes. A copy with the credit returned four cycles later passed and gave the rates of the unit as built (0.9944, 0.9918 and 0.9922).
     - low
     - The text now gives the 13-cycle loop, the 12-record condition, and the idle of up to 12 - k cycles behind a shorter group ahead (the last group of a job or a closing pad of k records). ``rungen_cut_gapless`` is added to the eight full runs of each record size at full key speed. It counts the cycles in which the cut holds no sorted group after its first record of the job while a key beat waits at the front, and it fails on any such cycle. It found 1,023, 511 and 255 such cycles in the copy with the five-cycle delay.
     - ``rungen_cut_gapless`` (``make test-rungen``, LANES 2, 4 and 8)
   * - L2
     - Eight runs of 16-byte records from the first key. The budget text bounds the rate by ``N`` / (``N`` + 1) and gives 0.87 for eight runs, but 8 / 9 is 0.889. The 0.870 is what ``make test-rungen`` measures at LANES 4 (32,768 records in 37,677 cycles). The sentence predates the rework, which shortened the measurement by five cycles (37,682 before).
     - low
     - The text now states the bound as 0.89 and the measured 0.870 separately, with the make target that measured it.
     - the rate from the first key printed by ``make test-rungen`` (reported, not checked)
   * - L3
     - Eight 4,096-record runs of 16-byte records at LANES 4. Row G1 and the account of smaller windows give a steady rate of 0.995, and the account sets the 0.984 of three-record windows against it. ``make test-rungen`` gives 0.9944 (one run every 4,119.0 cycles) on the unit as built and on the unit before the rework alike, as the README says. The 32- and 48-byte rates (0.9918 and 0.9922) and the 16- and 32-record runs (0.8421 to 0.9143) are also unchanged by the rework.
     - low
     - G1 and the account of smaller windows now give 0.994, and the account says that the 0.984 was measured on an earlier design.
     - ``rungen_l4_rate_rec16`` (``make test-rungen``), listed in the known issues

The rows P1 to P5 were worked on the design text of the registered word grant path before its RTL was written, against the read budget and the root round trip of the same note, the RTL of the word ports, the banks and the tie engines, and the port model of the tree testbench. Nothing was run for the review.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - A read refused in cycle t was presented again in t + 2 at the earliest, so a class with k reads in one leaf took 2k - 1 cycles (level 4, about three reads a class: five cycles instead of three). The step issue cycles grow to 3.60 and 3.26 at level 1 and to 8.08 and 6.68 at level 4, about 4.2 more context cycles a request, and the seven contexts below the root then saturate at the 1.25 records per cycle of the budget. The port bound of the design came to 31.9 of 32 port cycles per cycle.
     - medium
     - A port with no other read of the same kind presents the same read in the next cycle, marked ``again``. The leaf takes such a read only if its own grant register for that port is clear, so a refused read is decided again in the next cycle and no read is granted twice. Port cycles per word and issue cycles are those of the budget again. A granted root read takes its port for one more cycle when no other root read waits, at most 3.23 port cycles per cycle, so the ports need at most 27.3 of 32.
     - ``fetch_f8_l4_grant_cases`` (``make test-fetch``, two reads of one class in one leaf at two words, the second granted in the next cycle, checked against the testbench's port model), the assertion of ``rh_fetch_bank`` that a read presented again after its grant is not granted, use case 2 (``make measure``)
   * - P2
     - The root rate was worked from the budget model (12.8 cycles a request), while ``make measure`` gives 1.32 records per cycle for 24-byte keys whose second suffix word decides (``uc2_second_suffix_word_rate``), about 15.25 cycles a request, on the earlier grant. One more cycle for the root entry and two cycles for every refused root read give 1.00 to 1.14. ``test-mtree-rate-tied`` (1.013 against 1.0) would fall to about 0.95 with a port model of the new rules.
     - medium
     - Two root entries, with the root credit set while one of them is free, so that the credit type and ``rh_tiebreak`` do not change. The reads of word 2 are written in cycle 2 and the round trip is 11 cycles again, and with P1 a refused root read is decided again in the next cycle. The port model of the tree testbench is not changed: it models the earlier grant for the tied rates of ``make test-mtree``, which must stay as they are, and the grant path of the RTL is measured at the top level.
     - use case 2 and ``uc2_second_suffix_word_rate`` (``make measure``: 1.56 and 1.26 records per cycle on ced33a2, against 1.62 and 1.32 with the earlier grant), ``test-mtree-rate-tied`` (``make test-mtree``, port model of the earlier grant)
   * - P3
     - At ``lanes`` 8 a port carries up to four root reads of one request (slots i and i + 32, words 1 and 2). With one root entry turning over every three cycles they are written in cycles 1, 4, 7 and 10, and the root round trip grows by three cycles, past the bounds of the ``word_port`` case.
     - low
     - The two root entries of P2 take the four reads in cycles 1, 2, 4 and 5, earlier than the 1, 3, 5 and 7 of the single entry before, so no bound of the architecture manual changes.
     - ``fetch_f8_l8_random`` and ``fetch_f64_l8_small_run`` (``make test-fetch``, root entries and presentation timing against the port model cycle by cycle), ``word_port`` (``make test-mtree``, port model of the earlier grant)
   * - P4
     - The cell estimate left out the response registers (11,022), priced the port registers low, counted the granule half swap once where the text placed 32 of them in the leaves (38,339), and left about 2,700 cells a leaf of the measured bank unexplained.
     - low
     - Rows corrected, to about 295,000 cells for the banks and ports. The swap sits in the granule port, which knows the granule's entry parity, four times in the unit. The bank with the new decision was synthesized: 203,953 cells for the 32 banks, about 6,400 a leaf, and 301,759 for banks and ports together.
     - ``make syn-unit-synth-rh_fetch`` on 6ba74b3 (per-module figures in Synthesis and layout, Units)
   * - P5
     - The text claimed no one-cycle path from a port through the leaves for every port, shared write reads at the same entry, which at ``lanes`` 8 is half a bank row, and presented a refused read again in t + 2 without saying that older or root reads may go first.
     - low
     - The claim is limited to the engine ports (the granule port buffer at ``lanes`` 8 keeps its path), write reads share a bank row, and the refused-read case says when the read is presented again.
     - ``fetch_f8_l8_random`` and ``fetch_f64_l8_small_run`` (``make test-fetch``, write granule grants by bank row against the testbench's model)

The rows N1 to N5 were worked on the design of the leaf output (Rhine-MSE architecture, Leaves) before its RTL was written, against the RTL of the leaf, the leaf side of ``rh_mtree``, the RAM wrapper and the platform's views of the register files. Nothing was simulated or synthesized for the review. The shared decode, the end of a run without a record count and the clock-gated descriptor and run entries were added to the leaf after this review and were not part of it.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1
     - The design kept a refused block on the register files' read data for cycles without a read. At the default the node refuses row r + 1 in cycles 2 to 4 after its read in cycle 1 and takes it in cycle 5. The Liberty view of ``fakeregfile_32x46`` says nothing of the read data between reads, the platform's Verilog model loads unknown data at every clock edge without a read, and the architecture manual (Storage) counts the hold only as an assumption of the models in ``syn/models``. On such a macro the node queues a wrong block in cycle 5, at LANES 2 and 4. No test could see it, because every simulation build kept its arrays in flops.
     - high
     - The row of a data block is kept in ``block_row_q`` and read again in every cycle in which the block stays, with the read pointer as address otherwise. The row on the output is never written while its block is there, because its first beat is still in the stream buffer, and an assertion checks that no queue write reaches it. The register-file models lose their read data in every cycle without a read when ``RH_MACRO_READ_LOST`` is defined. A copy of the RTL without the second read fails ``fetch_f8_l4_macro_read`` at cycle 107 on the assertion that a refused block does not change.
     - ``fetch_f8_l2_macro_read`` and ``fetch_f8_l4_macro_read`` (``make test-fetch``), built with ``RH_ASAP7_MACROS`` and the register-file models in that mode, with every block checked against the model and the assertion that a refused block does not change
   * - N2
     - The design text loaded the slot only on a read and cleared neither the end flag on a read nor the pads on an end push. A leaf that ends a run of slot 0 and then has an empty run of slot 1 would send slot 1's end marker with slot 0, and the first data block after an end marker would go out as an end marker. The text did not say which output registers are reset.
     - low as text, high if built as written
     - The text gives the load of every output register for a read and an end push, and all of them are reset. The RTL loads them so.
     - the random cases of ``make test-fetch`` (``fetch_f8_l2_random``, ``fetch_f16_l4_random``, ``fetch_f8_l8_random``), whose third group has an empty last run and whose groups use different slots, with the slot and end flag of every block checked against the model, and the kill cases ``fetch_f8_l4_kill``, ``fetch_f8_l4_kill_behind`` and ``fetch_f16_l2_kill_behind``
   * - N3
     - The case of the queue running empty said that ``starved_o`` rises in cycle 2 without a burst in flight. The beat in cycle 2 still counts its burst in flight, and from cycle 3 the committed row of the receive side is past the read pointer, so ``starved_o`` stays low in that case.
     - low
     - Corrected in the text. The rule itself (read pointer at the committed row, no block on the output, no burst in flight) is unchanged apart from the empty output, so no cycle model of ``starved_o`` is added.
     - no new test, a text correction. The assertion of ``rh_fetch`` that a starved leaf is served within ``fan_in`` issues runs in every ``make test-fetch`` case.
   * - N4
     - The section did not say that ``rh_fetch`` still misses its target of 350,000 cells. The 162,000 cells it leaves for the banks, ports, scheduler and top are exceeded by ``rh_fetch_bank`` alone (513,301 on 2c39ec7), and the per-leaf figures come from a mapping by hand, not from the make target.
     - medium
     - The section gives the expected unit total (about 831,000 cells with every change to the leaf) and the miss of about 481,000, and names the word banks as the part that the target now depends on. The miss stays in the known issues until ``make syn-unit-synth-rh_fetch`` runs on the new RTL.
     - ``make syn-unit-synth-rh_fetch`` (outside CI), not yet run on this RTL
   * - N5
     - The architecture manual (Errors and abort) still described dead marks on the blocks of an output stage that keep their mark after the slot is reused, and the verification manual said that the end markers of three empty runs fill the output stage in the record queue fill case. With one block on the output only the first end marker leaves the ring, and the queue still reaches its bound.
     - low
     - Both paragraphs rewritten for a single block on the output.
     - the record queue fill of ``fetch_f32_l4_small_run`` and ``fetch_f64_l8_small_run`` (``make test-fetch``) with the overrun assertion and the assertion on writes to the row on the output

The rows Q1 to Q5 were worked on the design text of the ``rh_fetch`` abort that does not wait for its read bursts (Rhine-MSE architecture, Kills in ``rh_fetch``) before its RTL was written, against that text and the RTL of ``rh_fetch``, the leaf, the read multiplexer with its grant stage and guard, ``rh_quiet_track`` and ``rh_jobseq``. Nothing was simulated for the review. The text already closed a dead run on the last beat of its last burst, because with the slot reused the next beat, in the following cycle, can belong to the new run behind it, and the review found that rule sound.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Q1
     - A request is taken by the read multiplexer well before it is sent. A fetch request of the aborted job taken in cycle t passes the grant register, the guard, the grant queue of 8 and the AR register, so ARVALID rises in cycle t + 5 at the earliest, and later behind a full queue or a low ARREADY. With the request taken at k + 3, ``rh_fetch`` quiet at k + 4 and the other units already quiet, the job completes at t + 3 and its AR goes out after the completion, and after a new job has taken the slot if the queue head is held longer.
     - high
     - ``rh_axi_rd_mux`` counts, per slot, the requests it has taken and not yet sent on AR or answered locally (``slot_pending_o``, set one cycle longer than the count), and ``rh_jobseq`` completes a killed slot only when all eight quiets are in and that flag is clear.
     - the flag against a count of taken, sent and locally answered requests at the ports in every cycle of ``make test-host`` (``host-mux-2``, ``host-mux-4``, ``host-mux-8``), and in every second kill of ``make test-jobseq`` a flag held past the last quiet, with the completion checked to come after it; ``abort_mid_pass_ar_stall_16`` and ``abort_mid_pass_ar_stall_64`` (``make test-top`` at the small build, ``make test-top-regress`` at the default), where ARREADY is held low from the ABORT write and the port monitor fails on any AR or AW of the aborted slot after its completion.
   * - Q2
     - The window fault of a refused request reaches ``rh_jobseq`` through the fault register of the grant stage and the fault register of the report merge. A killed job whose refused fetch request was taken just before its quiet could complete before the fault arrived and end with BUS_ERROR in place of WINDOW_FAULT.
     - medium
     - The flag of Q1 also covers a refused request until its local answer ends, and it stays set one cycle after its count reaches zero, so the fault arrives while the slot is still being killed.
     - the flag check of ``make test-host`` over the rejected bursts of its window-edge and rejected-then-allowed phases. No top-level case places a refused fetch request in a full grant queue at a kill.
   * - Q3
     - The text claimed that a late burst never delays a quiet. A refused request is answered only after every earlier burst of its client and holds the shared grant queue meanwhile, so a fetch burst held by the memory for 20,000 cycles ahead of a refused fetch request of another job stops the requests of every client for as long, and with them the quiet and completion of any job that has a request waiting.
     - medium
     - Both multiplexers count their bursts in flight per client and slot, and a local answer waits only for the earlier bursts of its own client and slot (row S1 and the text before it).
     - the local answer check of ``make test-host`` (``host-mux-2``, ``host-mux-4``, ``host-mux-8``), which fails a local answer given while a burst of its client and slot is at the memory and counts the answers given while a burst of another slot of the client is there
   * - Q4
     - The use case 4 row of the budgets named only ``rh_fetch`` and the write bursts, although ``rh_gather`` and ``rh_extract`` still hold a killed slot for their own read bursts, so a mid-gather abort still waits for up to 32 read bursts at the memory's latency.
     - low
     - The row names the read bursts of ``rh_gather`` and ``rh_extract`` that still drain.
     - ``abort_gather_queued_behind_gather`` (``make test-top``) and ``uc4_abort_gather_busy`` (``make measure``), measured against 4,096 cycles
   * - Q5
     - The interface manual said that the bursts of an aborted job are completed, which software reads as completed before its completion, while merge reads can now be outstanding after it.
     - low
     - The Abort section and the reset procedure of the interface manual say that such reads can be outstanding after the completion, that their data is discarded and that STATUS bit 0 stays clear until they are answered.
     - STATUS bit 0 follows the idle output of the read multiplexer, which ``make test-host`` checks against the bursts outstanding in its memory model. No top-level case reads STATUS while a burst of an aborted job is held.

The multiplexers' count per client and slot was reviewed as a design text, with its RTL written while the review ran and committed after its findings, against the RTL of the read multiplexer, its grant stage and the read beat path and burst issue of ``rh_fetch``. The cases worked were a refused fetch request of one slot with fetch bursts of its own and of another slot in flight, memory beats of another slot interleaved with the SLVERR beats, two refused requests of different slots back to back, a held client's slot change, the pending flag of row Q1 and the idle output. No fault was shown on the read side. The write multiplexer and the write clients were not part of the review, and neither were ``rh_gather`` and ``rh_extract``, which take responses of one slot at a time because they are held at a slot change. The change rests on the rule of the interface manual that every client takes responses of different IDs in any order and interleaved, since a local answer now keeps order only within its own ID, as the memory does. The top-level case ``abort_beside_held_read`` (``make test-top``, small build) aborts a job while its fetch requests wait in the read multiplexer behind a held ARREADY and beside a scratch read of another job that the memory holds for 20,000 cycles. It found no refused request, because an aborted job's windows stay open until its completion and the waiting requests are sent, so the case of row Q3 needs a request outside its job's windows, which the units do not issue for a valid descriptor.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A refused request still holds the shared grant queue while an earlier burst of its own client and slot is at the memory. A fetch burst of an aborted job held by the memory for 20,000 cycles ahead of a refused fetch request of the same job stops every client's reads for as long.
     - medium
     - None. The grant queue is kept, and the case is listed in the known issues.
     - none, listed in the known issues

The rows U1 to U6 were worked on the rule for the order of the merge tree's quiet against the blocks of the next group at the root (Rhine-MSE architecture, Quiet of the merge tree), against the RTL of the merge tree, ``rh_quiet_track``, ``rh_write``, ``rh_check``, the free side of the ``rh_fetch`` leaf and the kill and command logic of ``rh_jobseq``. Nothing was simulated for the review. The rule leaves the quiet unordered against the blocks of other slots and changes no RTL, because ``rh_write`` and ``rh_check`` act on the kill and never on the tree's quiet. The tree testbench, which had required the quiet first, was changed to check the rule instead.

The rows W1 and W2 were worked on the text that settles the refusal of an engine read on a bank pair held by a write read (Rhine-MSE architecture, Word banks and read ports), against the RTL of the banks, the word ports, the bank wiring of the leaf, the read, join and free logic of ``rh_write`` and the step and request logic of ``rh_mtree_node``. The text keeps the rule of the RTL, which refuses the engine read at any row, where the architecture manual had let it share the pair at the write read's row. No timing report was read for the review and nothing was simulated. The review found no data corruption, hang or deadlock and no claim about ``lanes`` 2 and 4 that fails.

The rows E1 to E8 were worked on the design texts of the early bus-error report of ``rh_rungen``, ``rh_fetch`` and ``rh_write`` before their RTL was committed, against the RTL of ``rh_jobseq`` and its report stage, the run writer, the group table of ``rh_fetch``, ``rh_write``, ``rh_write_pack`` and the failed-beat path of ``rh_extract``. Nothing was simulated for the review, and the cycle and request counts were worked by hand. ``rh_gather``, the kill path of ``rh_extract``, the PERF_RECORDS paragraph, resets in mid-operation and window faults meeting an early report were not part of it.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - U1
     - The text said that when a kill finds the group still merging in the root node, the next group's first block leaves the root after the quiet unless blocks of the slot remain in the root queue. At ``lanes`` 4, with slot 3 killed at k after its last step at k - 1 and slots 0 and 1 killed at k + 1 and k + 2 with nothing in the tree, the lower slots are reported first and slot 3 is reported at k + 7, the cycle in which the next group's first block reaches the root port. The same happens at ``lanes`` 2 and 8.
     - medium
     - The clause is removed. The quiet stays unordered against the blocks of other slots, and the case row adds one cycle for each other slot reported first. No unit above the tree orders anything on the quiet.
     - the quiet bound of the tree testbench at every kill of ``make test-mtree-f2l4``, ``make test-mtree-f8l2`` and ``make test-mtree-f8l4``, which counts the other slots reported first, and its scenario ``kill_lower_slots``, which kills slot 3 after a root step of its group and slots 0 and 1 one and two cycles later, with and without blocks of their own in the tree, and fails unless both are reported ahead of slot 3
   * - U2
     - The bound of k + log2(2 x ``lanes``) + 4 with ``rh_write`` at the root left out the cycle that each other slot reported first adds. With six blocks of slot 1 in the root queue at k, ``rh_write`` not ready at k and slot 0 killed at k + 3 with nothing held, slot 1 is reported at k + 8.
     - medium
     - Both bounds add one cycle for each other slot reported quiet first (three at most), and the testbench bound counts them.
     - the tree testbench's scenario ``kill_write_drop`` (``make test-mtree``), which kills slot 1 with the root queue full of its blocks and the root not ready, takes a block in every cycle from k + 1 as ``rh_write`` does, kills slot 0 where its earliest report meets slot 1's, and checks both bounds. No top-level case runs the bound with ``rh_write`` itself at the root.
   * - U3
     - The first case row put ``rh_write`` on a timeline in which the root port is not ready at k + 1. ``rh_write`` drops a block of a killed slot at once from k + 1, so the stall there comes only from the tree testbench.
     - low
     - The row says that the stall is the testbench's and gives the ``rh_write`` timeline beside it.
     - ``make test-mtree-f2l4`` (mixed scenario, RTL engine, seed ``second``). No top-level case of ``make test-top`` yet places the next job's blocks behind a killed group in the root queue.
   * - U4
     - The text gave ``rh_write`` a slot compare when it takes a root block. It has none. The block carries the current group's slot because groups keep command order at the root, including cycle k, and an assertion checks it.
     - low
     - The text gives the slot as a consequence of the group order and names the assertion.
     - the assertion ``root block taken for a group of another slot`` in every test that runs ``rh_write`` (``make test-write``, ``make test-top``)
   * - U5
     - The text said that a killed block frees nothing. In cycle k its group is not yet marked, so a block in the join stage can send its frees in that cycle.
     - low
     - The text says that from k + 1 a killed block frees nothing, and why a free sent at k does no harm (the leaf's free pointer comes from the sequence in the free and moves to the end of a dead run when the run leaves the ring).
     - no test, a text correction
   * - U6
     - The verification paragraph failed any block of the killed slot after the next group's first block, which the third case row allows for a later group of the killed job. The fourth row said that no block of the killed job is left in a node and then that some stay queued in node input queues.
     - low
     - The rule fails only a block after the quiet. The stricter check is described as one that holds in the testbench's own scenarios, which queue no later group of the killed job. The fourth row speaks of live blocks, and of dead ones dropped at the head.
     - the root checks of the tree testbench (``make test-mtree``) and its scenario ``kill_later_group``, which kills a job while its later group waits in the root queue behind the end marker of another job's group, holds the root until k + log2(2 x ``lanes``) + 2, and checks that those blocks leave after that group, which stays exact, and before the quiet
   * - W1
     - The new text replaced the grant list and the paragraph after it, and so dropped four statements: how a refused read is presented again, the registered picks of the grant cycle, ``write_bound`` at ``lanes`` 8 and the checks of ``rh_fetch_word_port``. Write progress still refers to ``write_bound``, which would then be defined nowhere in the architecture manual.
     - low
     - The four statements follow the new assertion sentence.
     - text only. ``write_bound`` runs in the ``lanes`` 8 case ``fetch_f8_l8_random`` (``make test-fetch``), and the credit and re-presentation checks of ``rh_fetch_word_port`` run in every case of ``make test-fetch``.
   * - W2
     - The text said that at ``lanes`` 8 an engine read of a record just behind the one being written can lose a cycle. Row r of pair p holds granules 8r + p and 8r + 4 + p, so a write read of granule g refuses a useful engine read only of g + 4 and only when g lies in the even entry. At 16-byte records g + 4 is four records later, and the loss is one cycle for each such meeting.
     - low
     - The text gives the two granules of a row and says that a write read of g in the even entry refuses an engine read of g + 4 in every cycle in which they meet, while one in the odd entry meets only g - 4, of a record that has already left the root.
     - the grant of every engine read at ``lanes`` 8 against the port model of ``tb_rh_fetch``, which refuses a read on a held pair at any row (``fetch_f8_l8_random``, ``make test-fetch``). No case counts how often the read of g + 4 meets the write read of g.
   * - E1
     - After a write error in cycle c the text let the failed group of ``rh_write`` go on writing until the kill reached it at c + 4, so up to four new AW requests of the job (seven with three other kills pending) could follow the error.
     - medium
     - The error marks the slot failed at the response edge, and ``rh_write`` handles it as killed from c + 1. A presented request stays up until taken.
     - the ``rh_write`` bench trials with AW held at the error (``make fetch-run-write_l2``, ``write_l4``), ``bus_error_bound_writer_scratch`` and ``bus_error_bound_writer_index`` (``make test-top``)
   * - E2
     - After a read error beat in cycle c nothing stopped the leaves of ``rh_fetch`` from issuing the job's runs until the kill at c + 5, up to five new AR requests (eight with other kills pending).
     - medium
     - The error report marks the slot failed from the group entry, never from the read ID, and no leaf offers a burst of a failed slot, so no AR of the job is first presented after c + 2.
     - ``make fetch-run-fetch_f8_l4_bus_error`` and ``fetch_f8_l4_bus_error_head``, ``bus_error_bound_fetch_read`` and ``bus_error_bound_fetch_read_queued`` (``make test-top``)
   * - E3
     - The general rule stopped only the unit that took the error response. The other units of the job stop at the kill, and no text gave that figure.
     - medium
     - Errors and abort gives the kill latency after a report, and the unit that took the response stops at once.
     - the ``measure_bus_error`` request counts of the five ``bus_error_bound_*`` cases (``make test-top``), each 0 requests after the error at the small build
   * - E4
     - ``rh_extract`` reported a header read error only once its bursts in flight had returned, about 200 cycles at a 200-cycle read latency, while run generation kept writing.
     - medium
     - ``rh_extract`` reports three cycles after the error beat and sends no end-of-job report for the failed job.
     - ``make test-extract-l4k40`` and the other extract benches, ``slverr_header_read`` and ``bus_error_header_read_slow`` (``make test-top``), which reads headers at 200-cycle latency and places the error response while run generation drains its first half
   * - E5
     - The run writer text cleared the failed mark only at the kill that follows its report. An error response at or after an abort's kill would leave the mark set, and the next job in the slot would drop its writes and hang.
     - medium
     - An error response of a slot being killed marks nothing and sends no report, and the mark is cleared while the slot is killed.
     - ``rungen_error_near_kill`` (``make test-rungen-lanes4``)
   * - E6
     - In ``rh_fetch`` a head OK report pushed back by one error report could meet a second error report in the next cycle and be lost, so a job with no error would never complete.
     - low
     - The head does not retire while the report register holds an error report, and its OK report leaves in the first free cycle.
     - ``bus_error_pair_fetch_two_jobs`` (``make test-top``), whose head group and queued group of ``rh_fetch`` take read errors one cycle apart beside a third job that must be exact, and the one-report-per-group assertion of ``rh_fetch_groups`` in every fetch bench and top-level case. No case places an OK report of a third job's head group in those cycles.
   * - E7
     - The same loss as E6 in ``rh_write``.
     - low
     - A head group ready to report waits without retiring while an error report holds the port.
     - the report-port trial of the ``rh_write`` bench (one error group, ``make fetch-run-write_l2``) and ``bus_error_pair_writer_two_jobs`` (``make test-top``), whose head and queued groups take write errors one cycle apart. At the small build that case cannot place the errors and is a known issue.
   * - E8
     - The interface specification gave no outcome for an ABORT that meets a bus error of the same job, nor the unit named when two units report an error in one cycle, nor the completion bound after an error.
     - low
     - Errors gives the bound, and Concurrent events gives both outcomes.
     - the five ``bus_error_bound_*`` cases check the bound, ``abort_at_error_rungen_write`` and ``abort_at_error_fetch_read`` place an ABORT 3 cycles before, in the cycle of and 3 and 24 cycles after an error response, and ``bus_error_pair_one_job`` places the errors of two units one cycle apart, in one cycle and four cycles apart (``make test-top``).

The rows V1 to V14 were worked on the design texts that register the ready of the multiplexers' client ports, the kill and quiet of ``rh_gather``, the root port, frees, kill and write read credit of ``rh_write``, the dead flags at the output of a merge node, the input of a stage of the merge cascade, the eligibility, last-beat flag and write granule grant of the ``rh_fetch`` leaves, and the request grant and kill of ``rh_tiebreak``. The last of these was not taken into the design (V14), so V13 stands for the merge tree's text only. The RTL of these changes was being written while the review ran. The cases were worked against ``rh_skid``, ``rh_axi_guard``, ``rh_quiet_track``, the kill and quiet logic of ``rh_check``, the free match and offer of the ``rh_fetch`` leaf, the dead flags of the merge node and its input store and the request check of ``rh_tiebreak``, and against the changed RTL of the multiplexers, ``rh_write`` and ``rh_fetch`` as it stood during the review. Nothing was simulated for the review. No fault was found in the registered dead flags of the merge node, the root skid register of ``rh_write``, the registered eligibility of the leaves or the last-beat flag in the shared decode, which still leaves a dead run to close on its own last beat.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - A descriptor read of ``rh_host``, which carries slot 0, and a read of ``rh_fetch`` for the job in slot 0 enter their client buffers in the same cycle while ARREADY is low, and slot 0 is then killed. The read multiplexer's count of requests taken and not yet sent added one per slot and cycle, so it reached zero with the fetch read still buffered, the job completed, and its AR left after the completion, checked against the windows of the slot's next job.
     - medium
     - The count adds every request taken in the cycle, up to four, from the cycle in which it enters a client buffer.
     - ``host-mux-2`` and ``host-mux-4`` (``make test-host``), whose model counts every request taken. A copy with one count per slot and cycle fails ``host-mux-4``.
   * - V2
     - STATUS bit 0 must stay clear while a request waits in a client buffer, and the text did not count a buffered request as pending. The multiplexer testbench checked the idle outputs only against the bursts at its memory model.
     - low
     - The busy flag of the grant stage covers the buffers, and the text says so. The testbench fails an idle output while any request that it has had taken is unanswered.
     - ``host-mux-2`` and ``host-mux-4`` (``make test-host``). A copy that leaves the buffers out of the busy flag fails at cycle 6.
   * - V3
     - With no grant register, the granted buffer head passes the round-robin arbiter, a 4:1 select and the 49-bit end address add of the window guard in one cycle, and the unchanged five cycles from a taken request to AR or AW rested on that path fitting the clock.
     - low
     - None needed. The flop-to-flop slack is +1,250.3 ps in the read multiplexer and +1,245.3 ps in the write multiplexer before placement.
     - ``make pnr-synth-rh_syn_axi_rd_mux`` and ``make pnr-synth-rh_syn_axi_wr_mux``
   * - V4
     - An abort in mid-gather while the gather's client buffer in the read multiplexer is full, so ``rd_req_valid_o`` is up with ready low in the kill's cycle. The text had ``rh_gather`` withdraw the request at k + 1, against the request handshake that every other client keeps, and a multiplexer check that a refused request stays up and unchanged would fail on it.
     - medium
     - Read requests leave ``rh_gather`` from a request register that holds a presented request until it is taken, and the kill port only blocks its load in cycle k. A presented write address stays up and its W beats are sent. The quiet waits for the responses of both bursts.
     - ``run_kill_stalled`` (``make test-gather``) with ARREADY and AWREADY low over k and k + 1, and the checks of the gather testbench that a presented request on either channel stays up and unchanged. A copy that drops the held write address is caught.
   * - V5
     - The quiet table gave a case for a gather command taken in the kill's cycle or the next, which cannot occur in the block, because ``rh_jobseq`` withdraws the command before the kill reaches the unit.
     - low
     - The row is removed, and the text gives the case only for a testbench that presents such a command, with its quiet in the fifth cycle after the take.
     - the gather testbench, which measures that quiet
   * - V6
     - A report of the slot can now leave ``rh_gather`` in the kill's cycle, which the kill port gated before, and the text did not say why that changes no completion.
     - low
     - The text says that such a report is of a finished command and that ``rh_jobseq`` ignores every report of a slot in its kill state.
     - no case places the last response of a gather in the kill's cycle
   * - V7
     - With the kill of ``rh_write`` registered, a write error response of a group of the slot in cycle k is taken before the kill marks the group, and the rule that a group whose kill arrives no later than its error response never reports the error could fail.
     - low
     - The registered kill counts as the group's mark in cycle k + 1 and sets its reported flag, so the report of an error taken in cycle k is masked, and the failed mark is cleared while the slot is killed.
     - the report assertions of ``rh_write`` in every write bench and top-level case. No trial moves an error response across the kill's cycle.
   * - V8
     - The root skid register of ``rh_write`` moves the tree's quiet bound with ``rh_write`` at the root one cycle later, and neither the tree testbench, whose root port has no skid register, nor a top-level case measures it.
     - low
     - The text says that the figure is worked from the skid rule and not measured.
     - none
   * - V9
     - At ``lanes`` 8 ``rh_write`` presents a write read against the registered credit less its read of the cycle before, so every refused write read costs one more cycle before the next read on that port.
     - low
     - None. At ``lanes`` 2 and 4 the credit stays at 2 and nothing changes. At ``lanes`` 8 the rate trials of the write bench give 8.00, 4.00 and 2.67 records per cycle for 16-, 32- and 48-byte records, but they have no refused read, so the cost of a refused read has not been measured against the earlier RTL.
     - ``fetch-run-write_l8`` (``make test-write``), with 11,042 refused reads in its random groups and the data exact
   * - V10
     - The banks of a leaf still choose the write read that wins a bank pair, and ``rh_fetch_granule_grant`` forms the grant that the port acts on by the same rule, with nothing to check that the two agree. At ``lanes`` 8, with two write ports on one leaf and one pair at two rows, a difference would let the port drop a read whose bank was read for another port, or present again a read that was served, so a granule is lost or read twice.
     - medium
     - The leaf takes the grant of ``rh_fetch_granule_grant`` and selects data only for a read that asks and is granted, and ``rh_fetch_bank`` asserts for every asking write port that the grant equals its own decision of pair and row.
     - the assertion in ``fetch_f8_l8_random`` (176 refused write reads), ``granule_port_l8`` and the fetch benches of ``make test-fetch``
   * - V11
     - The skid register at the input of each stage of the merge cascade is said to cost no cycle, and the rates of run generation had not been measured with it.
     - low
     - None needed. The rates are the same as without the skid registers: 0.9944 in the steady state and 0.870 from the first key for 16-byte records, 0.9918 and 0.9922 for 32 and 48 bytes, 0.8421 and 0.9143 for runs of 16 and 32 records of 32 bytes, and 0.8421 and 0.9126 for runs of 16 and 32 records of 48 bytes.
     - the rates and kill trials of ``make test-rungen``
   * - V12
     - The text on write granule reads did not say where the new grant goes or that the leaf still decides the bank read itself.
     - low
     - The text gives both and the check of V10.
     - no test, a text correction
   * - V13
     - The text of the merge tree's quiet had ``rh_tiebreak`` refuse a node's tie request presented in the kill's cycle, and the registered grant of ``rh_tiebreak`` has no kill term in its ready, so it can accept that request. Nothing is lost, because the node drops the request at the end of the cycle and the context is marked by the registered kill in the next cycle and sends no reply. The two texts disagree, and the check in ``rh_tiebreak`` that a node never withdraws a request must still allow the withdrawal in the cycle after a kill.
     - medium
     - The merge tree's text no longer relies on a refusal. A request of the slot presented in the kill's cycle is either refused or taken by a context that the kill marks and that sends no reply, and the node ignores replies with no request outstanding.
     - the assertions of ``rh_mtree_node`` in ``make test-mtree`` with the RTL engine
   * - V14
     - The root's ready now follows the registered busy flag of its context, and every other node waits one cycle more for its acceptance. The contexts are the smallest margin of the budget at use case 2.
     - low
     - The change is not in the design. With it the tied root rate of the 8-way tree fell from 0.974 to 0.927 records per cycle, and use case 2 was not measured, so ``rh_tiebreak`` keeps its tie request ready and kill as they were and its paths from input to output ports stay a miss of its synthesis timing (Known issues of the README).
     - ``test-mtree-rate-tied`` on the change

The rows RX1 to RX4 were worked on the design text of the ``rh_extract`` abort that no longer waits for the previous job's extraction (Rhine-MSE architecture, Extraction, Kills) before its RTL was written, against that text, the RTL of ``rh_extract`` before the change, ``rh_quiet_track``, the read multiplexer with its grant stage and the report and withdrawal paths of ``rh_jobseq``. Nothing was simulated for the review, and every case was worked by hand. No fault was found in the generator's timing at a kill in the cycle of a command accept or of the job handoff, in the wait of a killed job's marker for room in the read data buffer, in the order in which a dead job consumes its beats ahead of the next job in the slot, or in a bus error followed by the kill. The review also found that ``rh_gather`` and ``rh_check`` hold no killed job's state behind another job's work, because each takes one command at a time and ``rh_jobseq`` withdraws the dead commands waiting for them.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RX1
     - Default build, ``rh_rungen`` ready in every cycle, the active job's last three groups emitted at k - 2, k - 1 and k, no burst in flight, so the quiet comes at k + 1. The text counted the entries "in the group register or the output queue at the quiet" without saying whether the entry that leaves the head in the quiet cycle counts. Counted, the stale count is one too high, and the first group of the next job in the reused slot is dropped without a handshake, so that job's extract report is short and ``rh_check`` fails it. Not counted, a live end token taken off the head in the quiet cycle entered the report stages and sent an OK report of the killed slot after its quiet.
     - high
     - At the quiet the stale count is set to the entries of the slot that are not dead and remain in the output queue after that cycle's push and pop, earlier stale entries included, and it falls only when such an entry leaves the head. No entry that leaves the head from k + 1 enters the report stages, and a token in them holds the slot.
     - ``kill_last_groups`` (``make test-extract``, nine builds), which kills a short job in each cycle from four before its last emit to two after, with the next job in the slot at once, checked exact, and fails unless some quiet finds entries of the slot in the output queue. A copy that counts the entry popped in the quiet cycle fails on the next job's indexes, and a copy whose report stages take tokens popped from k + 1 and hold nothing sends reports after the quiet.
   * - RX2
     - Job A active, job B queued behind it with all its bursts answered, B killed at k. B's quiet comes at k + 1, and in that cycle A ends and B is activated. A queued flag set from the registered kill is still clear when it is taken over, and the span assembler's own flag is never set because the kill is cleared at the quiet, so B emits groups that ``rh_rungen``, which reports the slot quiet at k + 2, takes as live.
     - high
     - Both dead flags are set from the kill's own cycle, and at activation the span assembler takes the queued flag ORed with the kill of the incoming job's slot in that cycle.
     - ``kill_at_activation`` (``make test-extract``), which kills the queued job in each cycle from three before its activation to three after, requires the quiet at k + 1 and fails any key of the job after k. A copy whose flags follow the registered kill fails there, and the design before the change gives the quiet 13 to 19 cycles after the kill.
   * - RX3
     - ``lanes`` 2 gives a read data buffer and a burst queue of 256 beats, and a sparse job of one-beat spans issues 256 one-beat bursts. With the memory holding them for 300 cycles, an 8-bit burst counter reads 0, the quiet comes at k + 2 with every burst outstanding, and a SLVERR on a late burst is charged after the quiet or to the next job in the slot.
     - medium
     - The counter has log2(beats + 1) bits, rounded up: 9 at ``lanes`` 2, 8 at ``lanes`` 4 and 7 at ``lanes`` 8.
     - ``kill_full_bursts`` (``make test-extract``, every build), which kills the job with as many one-beat bursts in flight as the buffer has beats, held for 400 cycles, the last with SLVERR, and requires the quiet exactly two cycles after the last beat, no report and the next job in the slot exact. A copy with 8-bit counters at ``lanes`` 2 reports the quiet with read data outstanding and ends the next job with BUS_ERROR.
   * - RX4
     - The text named two holders of a killed slot and gave the quiet as the later of k + 2 and the second cycle after the last read beat. With nothing held the quiet tracker gives k + 1, and a token taken off the head at k holds the slot until k + log2(``lanes``) + 2.
     - low
     - The text names three holders (the request generator, the bursts in flight and a token in the report stages) and gives the quiet once, as the latest of four cycles, plus one for each other slot reported first.
     - the quiet of every kill of ``make test-extract`` against that bound, and the quiet at exactly k + 1 in ``kill_at_activation`` and ``kill_queued``

The rows RG1 to RG5 were worked on the design text of the run generation abort (Rhine-MSE architecture, Run generation, Halves and the drain and Kills in ``rh_rungen``) before its RTL was written, against that text, the RTL of ``rh_rungen`` before the change, ``rh_quiet_track``, the write multiplexer with its grant stage and the command withdrawal of ``rh_jobseq``. Nothing was simulated for the review, and every case was worked by hand. No fault was found in the order of the live and dead counts of the command and key queues, in the key stream of ``rh_extract``, which presents no beat of a slot after the cycle of its kill, in the tag table, in the release of filling and full halves, in a reuse of the slot while the dead run is still in the drain, or in the quiet at k + 2 for a killed job with nothing in the run writer.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RG1
     - Three short jobs of other slots are queued ahead of the killed job's data in the run writer. The write multiplexer grants a new slot of ``rh_rungen`` only once every response of the open slot has arrived, so the killed job's data drains after two write round trips in series, and after four when one of its bursts was presented before the kill. The text allowed one.
     - medium
     - The writer's wait is given as its W transfers plus one write round trip for each change of slot among the bursts ahead of the killed job's data (three at most) and one for its own presented burst. The multiplexer is unchanged.
     - ``rungen_kill_writer_queued`` and ``rungen_kill_writer_presented`` (``make test-rungen``), with a model of the multiplexer's client buffer and its hold at a change of slot
   * - RG2
     - With WREADY held low the grant queue and the write order queue of the multiplexer hold 15 granted bursts ahead of the killed job's first burst, not eight, and the host writes one beat per turn, not 1 KiB.
     - low
     - The text counts 15 granted bursts and one host beat per turn and gives the figure for ``lanes`` 2, 4 and 8.
     - the same cases
   * - RG3
     - The killed job has no burst presented and its data waits behind an older job's granted burst. The text said the writer's bursts are left unmarked because a presented burst follows the older bursts on W in any case, which does not hold here.
     - low
     - The text gives the real reason: dead marks in the burst and token queues would need the count pair there as well, and the wait is bounded by RG1 and RG2.
     - ``rungen_kill_writer_queued``
   * - RG4
     - The older run's end marker leaves the root at k + 1, so the killed run moves from next to current at that edge. A current flag copied from the registered next flag is clear at k + 2, and the quiet slips to k + 3.
     - low
     - A root run and a draining half are dead when their flag is set or their slot is being killed, and the current flag takes the next run's combined value at the handover.
     - ``rungen_kill_root_move`` and ``rungen_kill_root_next`` (``make test-rungen``)
   * - RG5
     - A half whose dead run has drained is freed and claimed by the next job's first record in the next cycle. A dead mark kept until the half is loaded again would free the filling half, and the next job's run would be written short and out of place.
     - low
     - The mark is cleared when the half is freed and is set only in Drain.
     - ``rungen_kill_dead_half`` (``make test-rungen``), the next job in the slot checked exact
