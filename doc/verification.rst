Rhine-MSE verification
======================

The top-level testbench drives ``rh_top`` through its register port and serves its AXI4 master from a behavioral memory. Every job is predicted by a transaction-level reference model written from the Rhine-MSE interface specification, and the index order is checked a second time by NumPy's stable lexsort over the decoded header fields. The testbench, the model and the tests were written from the specification alone, without reading the RTL.

Testbench
---------

The testbench is plain SystemVerilog for Verilator 5.052, built with ``--binary --timing --assert`` from the top module ``tb_top``. It uses classes, tasks and queues, and no UVM.

.. list-table::
   :header-rows: 1

   * - Component
     - File
     - Function
   * - ``tb_top``
     - ``dv/tb/tb_top.sv``
     - Instantiates ``rh_top`` with the configuration given by ``RH_FAN_IN``, ``RH_LANES`` and ``RH_MAX_KEY``, drives clock and reset, runs the case script, dumps results and prints measurements. It also holds the reset checks and the cycle watchdog. The memory model has a reset of its own, so that the block can be reset alone while the memory keeps running.
   * - ``rh_axi_mem_model``
     - ``dv/tb/rh_axi_mem_model.sv``
     - AXI4 slave over a sparse byte memory. Random or fixed latency per burst, reordering across IDs with order kept within an ID, read data of different IDs interleaved beat by beat as an option, random stalls on AR, R, AW, W and B, SLVERR or DECERR injection by address range or rate, for reads, writes or both, a patch of up to 64 bytes that is written into memory when the first read overlapping a given range is accepted, and a hold of the read bursts of one slot (see Read hold). It checks INCR bursts of full, beat-aligned beats, at most 1 KiB, no 4 KiB crossing, WLAST on the last beat, AxCACHE and AxPROT zero, and stable payload while VALID waits for READY.
   * - ``rh_host_model``
     - ``dv/tb/rh_host_model.sv``
     - AXI4-Lite register driver, descriptor ring writer and completion ring reader. Completions are serviced on ``irq_o``, with a poll every 256 cycles as a fallback.
   * - ``rh_port_monitor``
     - ``dv/tb/rh_port_monitor.sv``
     - Window and strobe checks on every request and write beat, completion detection and output-rate bookkeeping.
   * - ``rh_tb_pkg``, ``rh_tb_if``
     - ``dv/tb/rh_tb_pkg.sv``, ``dv/tb/rh_tb_if.sv``
     - Shared memory, memory settings, the job table, and the register interface with its clocking block.

The memory is stored by 64-byte line. Bytes that were never written read as a pattern of their address, so a read outside the data a case placed returns recognizable data rather than zero.

Read hold
~~~~~~~~~

AXI4 lets a memory return the bursts of one ID long after those of other IDs, and the read hold models such a memory for the bursts of one job slot. A case step arms it with a slot, a client (host, extract, fetch, gather or any) and a number of cycles. From then on every read burst whose ARID carries that slot in bits 9:8 and that client in bits 7:6 is held when its AR is accepted. A held burst is not returned before that many cycles after its AR, or at all when the number is 0, unless a release comes first. A release returns every held burst to its ordinary latency. The bursts of other IDs pass a held burst, also when the memory does not reorder, while the younger bursts of its own ID wait behind it, so order within an ID is kept. A hold is off by default and changes no random draw of the memory, so cases without one are unchanged.

.. list-table::
   :header-rows: 1

   * - Case step
     - Script line
     - Effect
   * - ``{"do": "hold_reads", "slot": 1, "client": "fetch", "cycles": 20000}``
     - ``HOLD 1 2 20000``
     - Holds the read bursts of the slot and client that are requested from now on. ``cycles`` 0 or absent holds them until the release.
   * - ``{"do": "hold_end"}``
     - ``HOLDEND``
     - Later bursts are not held. The held ones stay held.
   * - ``{"do": "release_reads"}``
     - ``RELEASE``
     - Ends the hold and releases every burst still held.
   * - ``{"do": "slot", "job": 2, "slot": 1}``
     - ``SLOT 2 1``
     - Error unless the port monitor has bound the slot to the job, that is, unless the job's requests carry that slot.
   * - ``{"do": "hold_ar", "cycles": 64}``
     - ``ARHOLD 64``
     - Holds ARREADY low for that many cycles from the next clock edge, on top of the random AR stalls. The end of the hold is printed as an ``ARHOLD END`` line with the number of cycles in which an AR waited.
   * - ``{"do": "quiet", "job": 1}``
     - ``QUIET 1``
     - Error unless the job was aborted and completed, held a slot at its completion entry, and issued at least one AR under that slot before the entry. The counts are printed as a ``QUIET`` line.

A hold that has taken no burst by its end or release is an error (HOLD_EMPTY), and so is a release that finds no burst still held (HOLD_RELEASE), so a case cannot pass without the late data it is meant to exercise. Every held burst is printed as a ``HOLD`` line with its cycle, ID, address and the cycle it is held until, and a release as a ``RELEASE`` line with the number of bursts it released. An ``await`` step with ``"or_limit": true`` goes on to the next step at its limit instead of ending the case, so that a release still comes when the awaited writes are stuck behind a held burst of the same ID.

Reset
~~~~~

The testbench asserts ``rst_ni`` at time 1 with a falling edge and releases it one time step after a clock edge. Simulations run with ``+verilator+rand+reset+2``, so every variable that reset does not clear starts from a random value. A reset in a case also resets the memory model, which drops its outstanding transactions as the specification requires.

At every clock edge while ``rst_ni`` is low, and at the first three edges after its release, every AXI VALID and READY output of the block and every READY and VALID output of the register port must be low. From the fourth edge after the release, RREADY and BREADY must be high. The first edge of the power-up reset is not checked, and every assertion is switched off with ``$assertoff`` until it has passed. A flop reset by a derived reset that starts at 0 from random initial state sees no falling edge, so in simulation it only takes its reset value at that edge, where silicon takes it at once.

Port monitor
~~~~~~~~~~~~

The testbench knows the windows of every job it submitted, computed by the reference model with the specification's rounding to bus beats. A job is in flight from the time its descriptor is placed in its ring until the monitor sees its completion entry written. Descriptors that fail validation have no windows.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Request range
     - The byte range AxADDR to AxADDR + (AxLEN + 1) x 2^AxSIZE - 1 of every AR and AW from clients 1 to 3 lies inside one rounded window of a job in flight that allows the access.
   * - Client
     - The window belongs to the issuing client: extract reads the header window, fetch reads scratch, gather reads the trace and index windows, run generation writes scratch, the writer writes scratch or the index list, gather writes the trace output.
   * - Ring accesses
     - Reads from client 0 lie inside a descriptor ring area and writes from client 0 inside the completion ring area, rounded to beats.
   * - Slot
     - A request of a bound slot lies inside a window of the slot's job. Host requests carry slot 0.
   * - Aborted slot
     - After the completion entry of an aborted job, no AR or AW of a block client carries that job's slot until a request of the slot fits only the windows of another job in flight.
   * - Slot order
     - A client issues a burst under one slot only while none of its bursts with the same tag under another slot is outstanding on the same channel pair. A burst is outstanding from its AR until its last R beat, or from its AW until its B. Every R last beat and B answers an outstanding burst of its ID.
   * - Write strobes
     - Every strobed byte lies inside the exact extent of a write window of a job in flight, or inside the exact completion ring area for client 0.

The AXI ID carries the job's slot in bits 9:8 above the client and its tag. The monitor binds a slot to the job whose windows hold the slot's first request, and from then on checks every request of that slot against that job's windows alone. The binding ends when the job's completion entry is written, so a request of an aborted or failed job after its completion entry fails the check, because it either fits no job in flight or binds the slot to a job whose windows do not hold it. Such a request is reported with the number of the completed job whose windows hold it. A request that fits windows of two jobs, a job bound to two slots and a host request with a nonzero slot are errors too. Cases place the jobs of one case apart by at least 4 KiB, so the first request of a slot names exactly one job.

The completion entry of an aborted job also makes its slot quiet. From then on every AR or AW whose ID carries that slot is an error (VIOL_ABORTED_SLOT), whatever its address, until a request of the slot fits the windows of another job in flight and none of the aborted job's windows. That request is the first of a new job in the slot, and the rule ends there. Host requests are not checked by this rule, because they always carry slot 0. The monitor counts the ARs under each job's slot up to its completion entry, and the ``quiet`` step fails a case in which the aborted job issued none, so the rule cannot pass a case that never exercised it.

A copy of the monitor that took the slot of every write as the neighbouring slot failed ``slverr_write_index`` and ``multi_pass`` at the small build with VIOL_SLOT and VIOL_SLOT_WINDOW errors, so the slot checks do fire on a request under the wrong slot. A copy of the testbench that took the older job of ``abort_queued_behind_pass`` and ``abort_gather_queued_behind_gather`` as completed at the ABORT write failed both cases at the small build, with 314 and 1,498 of that job's later requests reported as requests after its completion, so a request of a job after its completion entry does fail these cases.

Reference model and independent check
-------------------------------------

``dv/model/rh_model.py`` predicts one job from its descriptor, its header array, the configuration and GLOBAL as the job took it when its descriptor was accepted. It covers validation in the specified order, key normalization for every field type, size, byte order and direction, the stable sort, run length and pass planning, scratch need, the windows, the index list, the gather output, the scratch regions left by the last pass that wrote each of them, and the completion entry with its index checksum.

Acceptance is seen by software only as HEAD moving past the descriptor, so the model gives a job a GLOBAL value only where the host's steps fix it. A GLOBAL write whose response returned before the doorbell applies, and a write issued after a HEAD read does not apply to the descriptors which that HEAD value had passed. Any other write between the doorbell and such a HEAD read leaves the job free to take either value. ``rh_case_gen.py`` replays every case script through this rule before it builds the jobs, and generation fails when a job could take more than one value.

``dv/model/rh_lexsort.py`` shares no code with the model. It decodes each field to its numeric value (unsigned, two's complement, or binary32 and binary64 ranked by totalOrder through a class, value, zero-sign and NaN-payload column), ranks the values, reverses the rank for descending fields and calls ``numpy.lexsort`` with the trace index as the last tie-break.

Case flow
---------

Every test is a named case in ``dv/tests/cases/`` (JSON). The name of a case is its seed. ``dv/tests/rh_run.py`` runs each case in three steps.

#. ``dv/tests/rh_case_gen.py`` builds the jobs, the headers and traces, the memory layout and a script for the testbench (``case.txt``), and stores the data for the checker (``case.json``, ``data.npz``). A case can state the status it means to provoke, and generation fails when the model disagrees, so an illegal-descriptor case cannot silently test the wrong check.
#. The testbench binary runs the script and writes ``results.txt``: register reads, completion entries as read by the host, dumps of the output areas, monitor errors and measurements.
#. ``dv/tests/rh_check.py`` compares the results with the model and with lexsort and prints PASS or FAIL with the first wrong output.

A test fails when any of the following holds.

* The simulation did not reach the end of its script, hit the cycle watchdog, hit a wall-clock time-out, or stopped on an assertion.
* The testbench or the monitor logged an error.
* A register read or the ``irq_o`` level differs from the specified value under its mask.
* A job has no completion, more than one, or a completion whose tag, status, detail, count, checksum or reserved bytes differ from the model.
* The index list differs from the model, the model differs from lexsort, the list is not a permutation, keys decrease, or equal keys leave input order.
* The trace output or a scratch region differs from the model.
* A measurement is missing or misses its target.

Aborted jobs must complete with ABORTED, count 0 and checksum 0, unless their completion was written before the ABORT write. The detail field of ABORTED is not checked, because the specification does not define it. A bus error must give BUS_ERROR with the unit and AXI response in the detail field. A job whose region 0 the memory altered between run generation and the first merge pass is predicted by merging the altered runs group by group, each merge keeping the order of its inputs and taking the lower run on equal keys. The detail bits follow from that output: bit 0 when a key is smaller than the one before it, bit 1 when the number of indexes differs from count, and bit 2 when the index checksum differs from that of 0 to count - 1. The completion, the index list and region 0 must match the prediction, and every patch must have been applied.

Test plan
---------

``make test-top`` builds the testbench at the default configuration (FAN_IN 32, LANES 4, MAX_KEY 40) and the small one (FAN_IN 8, LANES 2, MAX_KEY 24) and runs every case of the list ``top`` on both. Jobs whose key is longer than MAX_KEY are expected to complete with KEY_TOO_LONG. Unless a case says otherwise, the memory answers reads after 1 to 40 cycles and writes after 1 to 20 cycles, reorders across IDs and stalls each channel 15% of the time.

.. list-table::
   :header-rows: 1

   * - Case
     - Checks
   * - ``regs_reset_w1c``
     - Reset values of every register, reads and writes of undefined addresses, read-only registers, ring registers ignored while their ring is enabled, IRQ_STATUS write-one-to-clear with ``irq_o`` following IRQ_ENABLE, an unmatched ABORT, and register reads started in the first cycle after reset and while reset is being released.
   * - ``ring_wrap``
     - Four-entry high ring, two-entry normal ring and four-entry completion ring wrapped with ten jobs in three batches, high ring before normal ring, final HEAD and TAIL values and PERF_JOBS.
   * - ``illegal_descriptors``
     - Every validation status from BAD_FIELD_COUNT to WINDOW_OVERLAP, several variants of each, descriptors failing two checks, and no memory traffic for any of them. A legal job follows.
   * - ``zero_records``
     - Jobs of zero records, with and without gather, complete OK without memory traffic.
   * - ``survey_shot_order``
     - One job of 3,000 records, 8-byte key of two signed big-endian fields, one pass.
   * - ``odd_counts``
     - Counts 1, 3 and 17, which are not multiples of LANES, with 8, 16 and 24-byte keys.
   * - ``multi_pass``
     - Two passes through run_log2 = 4 with 8 and 20-byte keys.
   * - ``three_pass_global_cap``
     - The run length capped by GLOBAL, three merge passes at the small build and two at the default.
   * - ``long_keys_prefix_ties``
     - 24 and 40-byte keys whose first 8 or 16 bytes are equal for every record.
   * - ``keys_all_equal``
     - Keys equal in all 40 (and all 24) bytes, which must keep input order.
   * - ``keys_last_byte``
     - Keys differing only in their last byte.
   * - ``every_field_type``
     - Unsigned, two's complement, binary32 and binary64 fields of every size, both byte orders and both directions, with NaNs of both signs, infinities, negative zero and denormals, and a schema of eight fields.
   * - ``one_run_all_records``
     - One run holding all the smallest keys (first run and last run), and a job whose records all fit one run.
   * - ``gather_trace_lengths``
     - Gather with trace lengths 240, 241 and 1,000 at unaligned bases.
   * - ``changeover_two_schemas``
     - Two queued jobs with 8 and 24-byte keys and different strides. The idle write cycles between them are printed.
   * - ``abort_mid_pass``
     - An abort during a merge pass while two other jobs run, an abort during gather, and an ABORT of a tag that is not in flight. The completion must be written within 4,096 cycles of the ABORT write.
   * - ``slverr_header_read``
     - SLVERR and DECERR on header reads of two jobs while a third job runs. The failing jobs end with BUS_ERROR from the extract unit and the third is exact.
   * - ``reset_mid_traffic``
     - Reset while two jobs run, a register read started in the first cycle after reset, and a new job after the rings are set up again.
   * - ``slverr_write_index``
     - SLVERR on a write response inside the index list of one job and DECERR on a run generation write inside the scratch region of another, while a third job runs. The failing jobs end with BUS_ERROR from the writer and from run generation, and the third is exact.
   * - ``signed_descending_fields``
     - Descending 4-byte two's-complement fields in both byte orders, holding the most negative and most positive values, zero, -1 and small values of both signs, next to unsigned, ascending signed, 1-byte, 8-byte and binary32 fields.
   * - ``check_error_corrupt_scratch``
     - Two-pass jobs whose region 0 the memory alters after run generation wrote it, at the first read of the altered beat. One record of the first job gets the trace index of its neighbour, so the checksum fails (detail 0x4). The second job has its two smallest keys swapped at the head of run 0, so the key order fails (detail 0x1). Both must end with CHECK_ERROR, the detail and the index list that an order-keeping merge of the altered runs gives.
   * - ``abort_behind_end_marker``
     - A one-pass job of 4,096 records (8,192 at the default configuration) whose runs hold nearly disjoint key ranges, so that leaves finish one after another, followed by a small job. The small job is aborted at its first scratch read, which must come while the large job is still in flight. The pair is then run again and the small job is aborted after the large one has issued eight index-list bursts. Each abort must complete within 4,096 cycles and the large jobs must be exact.
   * - ``abort_queued_behind_pass``
     - Default configuration only. A one-pass job of 12,288 records in 24 runs of 512, whose runs hold nearly disjoint key ranges, and a job of 256 records in 16 runs behind it. The memory withholds read data in 65 % of the cycles, so the first job's pass runs on for several thousand cycles after the abort. The second job's runs are written early in the first job's pass, so its group is queued in ``rh_fetch`` and ``rh_write`` behind the first job's group, and its runs enter the leaves that the first job has left, behind that job's end markers. The second job is aborted at its fourth scratch read, when the first job must still be in flight and must have written at most a quarter of its index list. The abort must complete within 4,096 cycles, the first job must be exact, and the port monitor fails any request of the aborted job after its completion entry while the first job runs on. ``abort_queued_behind_long_pass`` is the full-size case.
   * - ``abort_gather_queued_behind_gather``
     - Default configuration only. A gather of 1,024 traces of 1,021 bytes and a gather job of 256 traces of 700 bytes behind it. When PERF_RECORDS shows both index lists written, and 256 cycles later, the second job is aborted. The first job must then be in flight and must have written at most a quarter of its trace output. The abort must complete within 4,096 cycles, the first job must be exact with its trace output, and no request of the aborted job may follow its completion entry. The trace reads that the second job had made at the abort are printed as an ``EVENTS`` line of the results.
   * - ``reset_procedure_idle``
     - The reset procedure with the memory still running. After a job has completed, two jobs run and both descriptor rings are disabled, both jobs are aborted, their completions are awaited and STATUS is polled until the idle bit is set. The block is then reset alone. The memory must hold no transaction at that point. The registers must read their reset values, and a new job with gather must be exact.
   * - ``reset_procedure_failing_completion``
     - The reset procedure while every write to the completion ring fails, with SLVERR at the default build and DECERR at the small one. A short job and two long jobs run. The port monitor counts the write attempts of each entry. The short job's entry must be sent exactly 16 times before the ring stops, and then CTRL bit 2 must be clear, STATUS bit 8 and IRQ_STATUS bit 3 set, ``irq_o`` high, the idle bit clear and TAIL and PERF_JOBS at 0. The procedure then writes CTRL with bit 2 set and both descriptor rings disabled, which sends the held entry again with a fresh count of 16, and aborts the two long jobs. The ring must stop again after 32 attempts in all, the block must stay busy, and nothing may be written for the aborted jobs. The ring is moved to 16 entries at a new base with HEAD and TAIL at 13, and the four registers must read back. Once CTRL bit 2 is set again, the three completions must arrive at entries 13, 14 and 15 of the new ring with one attempt each, TAIL must wrap to 0 and the idle bit must be set. The block is then reset alone, and two more jobs, with the completion ring at a third base, must be exact.
   * - ``descriptor_read_ctrl_race``
     - A doorbell and a CTRL write that disables both descriptor rings, presented 0 to 24 cycles apart in either order. The host presents the second write before the first is answered, and records the clock edge of each write response. Each of 18 points publishes one small job on the high or the normal ring, waits until STATUS bits 9 and 10 are clear, and reads HEAD then and 64 cycles later. With the CTRL response before the doorbell response, the descriptor must not be read. With the CTRL response after it, the specification gives no read latency, so the read may or may not happen, but a read must be accepted. HEAD must move by at most one entry and by as many entries as the port monitor saw descriptor reads, and neither may change once the two bits are clear. The sweep must hold points of both outcomes. The rings are then enabled again, and every job must complete once and be exact. The register port answers two writes at least two cycles apart, so the two responses never land on neighbouring edges. At both builds the descriptor was not read at CTRL responses two and three cycles before the doorbell response and was read at every distance after it, and at two to four cycles after it the read request reached the AXI port one to three cycles after the CTRL response.
   * - ``random_amber``, ``random_basalt``, ``random_cobalt``
     - Random multi-job cases at the small configuration, described below.
   * - ``fetch_error_beside_three_pass``
     - A batch drawn by an earlier version of the random case generator, kept at the small configuration with its memory settings: GLOBAL 0x400 (run cap 16, output check off), a DECERR on a run generation write, an SLVERR on a region 0 read by fetch, and two exact jobs, one of them in three passes.
   * - ``tied_write_backpressure``
     - A job of 3,000 records with 24-byte keys whose 8-byte prefix is the same for every record, in runs of 128, and a job of 1,200 records with 16-byte keys of the same kind, in runs of 64. The memory holds AWREADY and WREADY low in 70 % of the cycles, withholds write responses in 60 % and stalls AR and R in 10 %.
   * - ``suffix_port_progress``
     - Default configuration only. One job of 8,192 records in 32 runs of 256 48-byte records, whose 40-byte keys tie through word 3 in groups of 128 and differ in word 4. Every run holds four records of each group, so group j lies at positions 4j to 4j + 3 of every run, and every run starts at the start of its 4 KiB stream buffer. By the bank map the four records fill entries 3j to 3j + 2 of all eight banks of a leaf, and every key word that the engines read of a record lies in one of the three bank pairs from which ``rh_write`` reads that record's granules. Whenever the engines read one group of a leaf while ``rh_write`` reads another group of the same leaf, their reads therefore fall on the same pairs at other entries. AWREADY and WREADY are low in 70 % of the cycles at random until the index list's second write burst, then for 1,400 of every 2,000 cycles in three periods, and then released. Reads are not stalled. The release must come before the index list's 25th write burst, the output and the runs must be exact, no assertion may fire, and the case must end within its watchdog of 250,000 cycles. Generation fails unless the model's runs hold every group at its positions with the first four key words equal.
   * - ``abort_tied_long_keys_mid_pass``
     - Three jobs in flight under write backpressure: AWREADY and WREADY low in 70 % of the cycles, write responses withheld in 60 % and AR and R stalled in 10 %. The first job holds 4,096 records in runs of 256 (512 at the small build) whose 40-byte keys (24-byte at the small build) share one 8-byte prefix and tie in four classes through the second key word. Behind it come a two-pass job of 2,200 records (1,500) with 24-byte keys (16-byte) whose prefixes tie in three classes, and a job of 2,000 records (1,500) with random 8-byte keys. At the first job's third index-list burst the write channel is held for 600 cycles and then runs again for 150 cycles, and the first job is aborted. All three jobs must be in flight at the ABORT write, and the first must have written at most 12 index-list bursts. The abort must complete within 4,096 cycles, no request of the aborted job may follow its completion entry, and the other two jobs must be exact.
   * - ``ties_last_byte_latency_steps``
     - A job of 4,096 records in runs of 128 (2,048 in runs of 256) with 40-byte keys (24-byte) in three prefix classes, and a job of 2,000 records in runs of 64 (1,000 in runs of 128) with 36-byte keys (20-byte) in two. Within a class the keys are equal in every byte but the last, so every tied request compares every key word of every item, and the last word of the second job is half masked. The later key words are a hash of the prefix, so the classes differ in every word. The read latency is 1 to 4 cycles until the first scratch read of each job and then changes twice during each job's pass, through 200 to 260, 1 to 300, 1 to 4 and 120 to 200 cycles.
   * - ``abort_tied_queued_behind_tied_pass``
     - A one-pass job of 2,048 records in 32 runs of 64 (8 runs of 256 at the small build) with 40-byte keys (24-byte) that are equal in every word but the last, whose values lie in a separate range for each run. The order therefore passes through the leaves one after another, and every tied request compares every key word. Behind it comes a job of 512 records in 32 runs of 16 (256 in 8 runs of 32) with 24-byte keys (16-byte) that share one prefix. Once the first job has written its first index-list burst and the second has made four scratch reads, the second job is aborted. The first job must then be in flight with at most 6 index-list bursts written. The abort must complete within 4,096 cycles, the first job must be exact, and no request of the aborted job may follow its completion entry.

On the RTL of commit 20f8e51, ``make test-top-default`` passed ``suffix_port_progress`` in 37,458 cycles, and 12 index-list bursts had been written when the write channel was released. On the RTL of commit 6820eac, before the word ports, the same case passed in 32,617 cycles with 15 bursts written at the release, run alone by ``rh_run.py`` on that commit's ``make tb-build-default``. The testbench does not see the word and granule ports inside ``rh_top``, so how often the engines' reads lost a bank to a write read in this case was not measured.

The tie and abort cases from ``abort_tied_long_keys_mid_pass`` on, and ``tied_groups_same_positions`` of the list ``regress``, were run on the RTL of commit 96837a4, each alone by ``rh_run.py`` on the builds of ``make tb-build-small`` and ``make tb-build-default``. The CPU time is that of ``rh_run.py`` for the one case, with generation and check.

.. list-table::
   :header-rows: 1

   * - Case
     - Build
     - Result
     - Cycles
     - CPU time
   * - ``abort_tied_long_keys_mid_pass``
     - small
     - passed, ABORT to completion 509 cycles
     - 33,914
     - 6.7 s
   * - ``abort_tied_long_keys_mid_pass``
     - default
     - passed, ABORT to completion 265 cycles
     - 26,908
     - 21.9 s
   * - ``ties_last_byte_latency_steps``
     - small
     - passed
     - 10,844
     - 2.9 s
   * - ``ties_last_byte_latency_steps``
     - default
     - passed
     - 15,387
     - 14.1 s
   * - ``abort_tied_queued_behind_tied_pass``
     - small
     - passed, ABORT to completion 66 cycles
     - 11,032
     - 3.6 s
   * - ``abort_tied_queued_behind_tied_pass``
     - default
     - failed, ABORT to completion 6,230 cycles
     - 11,409
     - 11.1 s
   * - ``tied_groups_same_positions``
     - small
     - passed, index lists at 0.433 and 0.298 records per cycle
     - 14,476
     - 3.5 s
   * - ``tied_groups_same_positions``
     - default
     - passed, index lists at 0.558 and 0.583 records per cycle
     - 59,153
     - 46.0 s

At the default build on 96837a4 the aborted job of ``abort_tied_queued_behind_tied_pass`` completed 181 cycles before the older job. Its blocks waited in the window queues of the leaf nodes behind blocks of the older job, and ``rh_mtree`` counted them as holding the slot until the older job's tied pass had drained them. Queued blocks of a killed slot now stop holding it at the kill (Rhine-MSE architecture, Errors and abort). The abort cases were run again, each alone by ``rh_run.py`` with the simulator seed 7 unless a seed is given, on the builds of ``make tb-build-default`` and ``make tb-build-small`` of commit 692a01e, and at the default build also on 9793983, the commit before the change. Every case passed on 692a01e and every other job was exact. The small build was not run on 9793983.

.. list-table::
   :header-rows: 1

   * - Case
     - Build
     - ABORT to completion on 9793983 (cycles)
     - ABORT to completion on 692a01e (cycles)
   * - ``abort_tied_queued_behind_tied_pass``
     - default
     - 6,230, failed
     - 59
   * - ``abort_tied_queued_behind_tied_pass``, seed 1
     - default
     - 6,178, failed
     - 35
   * - ``abort_tied_queued_behind_tied_pass``, seed 3
     - default
     - 1,332
     - 208
   * - ``abort_queued_behind_pass``
     - default
     - 55
     - 55
   * - ``abort_queued_behind_long_pass``
     - default
     - 24
     - 24
   * - ``abort_behind_end_marker``
     - default
     - 48 and 19
     - 48 and 19
   * - ``abort_gather_queued_behind_gather``
     - default
     - 65
     - 65
   * - ``abort_mid_pass``
     - default
     - 127 and 69
     - 127 and 69
   * - ``abort_tied_long_keys_mid_pass``
     - default
     - 265
     - 265
   * - ``uc4_abort_gather_busy``
     - default
     - 153
     - 153
   * - ``abort_tied_queued_behind_tied_pass``
     - small
     - not run
     - 66
   * - ``abort_behind_end_marker``
     - small
     - not run
     - 53 and 36
   * - ``abort_mid_pass``
     - small
     - not run
     - 308 and 89
   * - ``abort_tied_long_keys_mid_pass``
     - small
     - not run
     - 509

Long cases
~~~~~~~~~~

The list ``regress`` holds cases that take more than about 30 s of one core at the default build, which the CI budget cannot take. ``make test-top-regress`` runs it outside CI on the build of ``make tb-build-default``, and ``make regress`` includes it. A case can name its lists per build, and ``tied_groups_same_positions`` and the five cases of aborts with held read data run in ``top`` at the small build and in ``regress`` at the default.

.. list-table::
   :header-rows: 1

   * - Case
     - Checks
   * - ``abort_queued_behind_long_pass``
     - As ``abort_queued_behind_pass``, with the memory settings of the test list, a first job of 65,536 records in 32 runs of 2,048 and a second job of 1,024 records in 32 runs of 32. The abort must come before the first job has written 64 of its 256 index-list bursts.
   * - ``three_pass_short_runs``
     - One job of 16,385 records in runs of 16 (run_log2 = 4), so that its 1,025 runs take three merge passes at FAN_IN 32. The completion, the index list and both scratch regions must match the model, and the model's order must match lexsort.
   * - ``tied_groups_same_positions``
     - Two one-pass jobs of 8,192 records in 32 runs of 256 with 40-byte keys (1,024 records in 8 runs of 128 with 24-byte keys at the small build). As in ``suffix_port_progress``, every run starts at the start of its stream buffer and holds group j at the same positions, one record per run in the first job and eight in the second. A group ties in every key byte but the last, and the later key words are a hash of the group, so neighbouring records of a run differ in every word and a word read for the wrong item changes the order. Every leaf then holds the records of one group at the same buffer positions, and the nodes of one level ask for the same word addresses on different leaves. AWREADY and WREADY are low in 70 % of the cycles until the second job's first index-list burst, then for three periods of 1,400 cycles with 600 free cycles between. The output must be exact within a watchdog of 250,000 cycles, and generation fails unless the model's runs hold every group at its positions. The index-list rate of each job is printed.

The abort cases were run at the default build on commit a5cd3e9: the list ``top`` in a clean ``.ci/run`` (``make test-top-default`` and ``make measure``) and the list ``regress`` by ``make test-top-regress``. Every case passed and its older job was exact. The same figures came from both lists on 752d9bf.

.. list-table::
   :header-rows: 1

   * - Case
     - List
     - ABORT to completion (cycles)
   * - ``abort_queued_behind_pass``
     - ``top``
     - 43
   * - ``abort_gather_queued_behind_gather``
     - ``top``
     - 33
   * - ``abort_behind_end_marker``
     - ``top``
     - 54 and 17
   * - ``abort_mid_pass``
     - ``top``, ``measure``
     - 201 and 124
   * - ``uc4_abort_gather_busy``
     - ``measure``
     - 208
   * - ``abort_queued_behind_long_pass``
     - ``regress``
     - 35 (95,093 cycles in all)

``three_pass_short_runs`` passed in 39,832 cycles in the same run of the list ``regress``. On the RTL of commit e972247, before ``rh_fetch`` and ``rh_write`` released a killed group in place, the aborted job's completion was written only 17 to 28 cycles after that of the older job: 5,335 cycles after the ABORT in ``abort_queued_behind_pass``, 20,771 in ``abort_queued_behind_long_pass`` and 2,820 and 1,667 in ``abort_behind_end_marker``.

Aborts with held read data
~~~~~~~~~~~~~~~~~~~~~~~~~~

These cases hold the read bursts of the aborted job in the memory with the read hold, so the memory returns them long after the ABORT, as AXI4 allows across IDs. They run in the list ``top`` at the small build and in ``regress`` at the default build. Each has the same first two jobs. A one-pass job of 4,096 records in 32 runs of 128 (2,048 in 8 runs of 256 at the small build) gathers traces of 340 bytes, and a job of 256 records in 8 runs of 32 is queued behind it. The hold takes the fetch reads of slot 1 for 20,000 cycles each. Both jobs are submitted together, so the first takes slot 0 and the second slot 1, and the SLOT step checks both on the ARID of their requests. The second job is aborted at its first scratch read, while the first job gathers. The abort must complete within 4,096 cycles, the first job must still be in flight at that completion and must be exact with its trace output, and no request of the aborted job may follow its completion entry. At the end the idle bit of STATUS is polled, for up to 40,000 cycles, because held bursts may still be outstanding.

.. list-table::
   :header-rows: 1

   * - Case
     - Checks
   * - ``abort_held_reads``
     - The two jobs alone. The hold ends at the abort's completion, and the held bursts return 20,000 cycles after their AR.
   * - ``abort_held_reads_slot_reuse``
     - Once the host has read the aborted job's completion, the hold ends and a new job of 4,096 records in 32 runs of 128 (2,048 in 8 runs of 256) is submitted. The first job is then still in flight in slot 0, and a descriptor is accepted into the lowest-numbered free slot, so the new job must take slot 1, which the SLOT step checks at its first header read. At the new job's first scratch read the held bursts, which the memory returns at the latest 20,000 cycles after their AR, are released, so read data of the aborted job returns while its slot belongs to the new job. The new job and the first job must be exact.
   * - ``abort_held_reads_release_mid_pass``
     - As ``abort_held_reads_slot_reuse``, with the release once the new job has written half of its index list (8 of 16 bursts, 4 of 8 at the small build). The await goes on after 10,000 cycles without them, so that the release still comes if the new job's reads wait behind a held burst of the same ID. The new job's index-list bursts at the release are printed as an ``EVENTS`` line.

The three cases were run on the RTL of commit dbb214d, each alone by ``rh_run.py`` on the builds of ``make tb-build-small`` and ``make tb-build-default``. Every one fails there only because the abort is acknowledged late, and is listed in ``dv/tests/known_issues.txt``, so it prints KNOWN-FAIL. The acknowledgement waits until every read burst of the aborted job has returned, which here is the one fetch burst held for 20,000 cycles. In the two cases with a new job that burst has therefore returned before the new job exists, so their release finds nothing held and reports HOLD_RELEASE, and the slot reuse with late read data is not reached on this RTL. Every other job was exact, no request of the aborted job followed its completion entry, and each new job took slot 1. A copy of ``abort_held_reads`` whose hold had no cycle limit and was released 3,000 cycles after the ABORT was run once at the small build, and the completion came 3,036 cycles after the ABORT, so a release does return the held bursts. The CPU time is that of ``rh_run.py`` for the one case, with generation and check.

.. list-table::
   :header-rows: 1

   * - Case
     - Build
     - Cycles from ABORT to the completion
     - Result
     - Cycles simulated
     - CPU time
   * - ``abort_held_reads``
     - small
     - 20,153
     - KNOWN-FAIL
     - 34,222
     - 11.3 s
   * - ``abort_held_reads``
     - default
     - 20,020
     - KNOWN-FAIL
     - 39,964
     - 32.4 s
   * - ``abort_held_reads_slot_reuse``
     - small
     - 20,079
     - KNOWN-FAIL
     - 37,105
     - 11.6 s
   * - ``abort_held_reads_slot_reuse``
     - default
     - 20,039
     - KNOWN-FAIL
     - 41,542
     - 32.9 s
   * - ``abort_held_reads_release_mid_pass``
     - small
     - 20,332
     - KNOWN-FAIL
     - 36,614
     - 10.9 s
   * - ``abort_held_reads_release_mid_pass``
     - default
     - 20,062
     - KNOWN-FAIL
     - 41,371
     - 32.1 s

Aborts with the read address channel held
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A read request that ``rh_fetch`` has taken before the kill of its job can still wait inside the block, and ARREADY low makes it wait longer. These cases check that no such request reaches the AR channel after the aborted job's completion entry. The first job is that of the cases with held read data. The second job holds 1,024 records in 32 runs of 32 with one 8-byte field, so it merges in one pass at the default build and in two at the small build, and the third holds 700 records in runs of 32 with one 4-byte field of 30 values. All three are submitted together. The fetch reads of slot 1 are held for 1,500 cycles, so the aborted job's merge bursts stay out past the ABORT. At the second job's fourth scratch read, with the first and third jobs in flight and both first slots checked by the SLOT step, the ``hold_ar`` step is followed at once by the ABORT write. The write is presented at the clock edge at which ARREADY goes low, so ARREADY is low before the register port accepts it, and in these runs the write's response came three cycles after the hold step. The abort must complete within 4,096 cycles, the other two jobs must be exact, the quiet rule of the port monitor applies to slot 1, and the ``quiet`` step requires at least one AR of the aborted job before its completion entry. The cases run in ``top`` at the small build and in ``regress`` at the default build.

.. list-table::
   :header-rows: 1

   * - Case
     - ARREADY held low
   * - ``abort_mid_pass_ar_stall_16``
     - 16 cycles
   * - ``abort_mid_pass_ar_stall_64``
     - 64 cycles

The cases were run on the RTL of commit ff577b4, each alone by ``rh_run.py`` with the simulator seed 7 on the builds of ``make tb-build-small`` and ``make tb-build-default``. Both passed at both builds. The completion still waits there for every read burst of the aborted job, so it comes about 1,500 cycles after the ABORT, when the held bursts return. In every run one or two ARs of the aborted job were accepted after the ABORT write, once ARREADY was high again, and before the completion entry. The CPU time is that of ``rh_run.py`` for the one case, with generation and check.

.. list-table::
   :header-rows: 1

   * - Case
     - Build
     - Cycles from ABORT to the completion
     - ARs under the aborted job's slot before its completion, and of them after the ABORT
     - Cycles with an AR waiting in the hold
     - Cycles simulated
     - CPU time
   * - ``abort_mid_pass_ar_stall_16``
     - small
     - 1,854
     - 23, 2
     - 16
     - 35,297
     - 11.9 s
   * - ``abort_mid_pass_ar_stall_64``
     - small
     - 2,459
     - 23, 2
     - 61
     - 35,305
     - 11.5 s
   * - ``abort_mid_pass_ar_stall_16``
     - default
     - 1,566
     - 22, 1
     - 12
     - 39,674
     - 34.1 s
   * - ``abort_mid_pass_ar_stall_64``
     - default
     - 1,619
     - 22, 1
     - 61
     - 39,440
     - 35.0 s

A copy of the testbench that made the aborted job's slot quiet at the ABORT write, in place of its completion entry, failed both cases at the small build with VIOL_ABORTED_SLOT on the two fetch reads that had waited behind ARREADY, one and two cycles after the hold ended. The rule therefore fails a read of the aborted job that reaches the AR channel after the point at which the slot was made quiet.

Random cases
~~~~~~~~~~~~

A case with a ``random`` entry is drawn from its name and build by ``rh_case_gen.py``. It runs two or three batches of two to four jobs through both rings. Each job has a random schema of one to eight fields whose sizes add up to a key length drawn from 1 to MAX_KEY, with every size, type, byte order and direction and random offsets that may overlap. Field values are random, heavily tied, constant, equal but for the low byte, in sequence, or special integers and floats. Counts range from 0 through small counts that are not multiples of LANES up to a few thousand, trace lengths from 240 to 65,536 including odd ones, and run_log2 is 0 or 4 to 12. About a third of the jobs gather, when their traces take at most 300,000 bytes. Between batches the case may write GLOBAL with a new run cap, and sometimes with the output check disabled. It first reads HEAD of both rings until HEAD equals TAIL, so the earlier jobs keep the value they took. Read data of different IDs is always interleaved beat by beat, and the memory latency, the stall rate of each channel and reordering are drawn once per case.

About a fifth of the jobs get one SLVERR or DECERR on a beat they must access (a header beat holding key bytes, an index-list write, a region 0 read or write, a trace read or a trace-output write) and must end with BUS_ERROR and the unit and response that the beat implies. About a quarter are aborted once they have made a drawn number of accesses to their scratch, header or trace-output window. Such a job must end with ABORTED within 4,096 cycles of the ABORT write, or exactly as the model predicts when its completion entry was written before the ABORT write ended. Every other job must match the model and lexsort, and every request is checked by the monitor.

``random_tied_pumice``, ``random_tied_rowan`` and ``random_tied_sienna`` run at the default configuration only and weight the draw towards the tie path. Their keys are 24 to 40 bytes long, with the fields placed back to back, and the first 8 key bytes of a job tie in groups of about 2, 4, 8 or 32 records, while the later fields are drawn as above. About 70 % of their jobs gather when the traces take at most 1,000,000 bytes. Most of their aborts come at a drawn index-list write, a quarter to three quarters of the way through the final pass, because only the final pass writes the index list.

``random_amber``, ``random_basalt`` and ``random_cobalt`` run in ``make test-top`` at the small configuration. ``make test-random`` runs every case of the list ``random`` at the small and default configurations. At the default build it holds 13 cases, the ten seeds from ``random_dune`` to ``random_meadow`` and the three tied seeds. Both lists were run by ``make test-random`` on commit 752d9bf, each on its own (``RANDOM_CFGS``), two cases at a time on the shared machine at a load of about 8 to 13, and again on commit a5cd3e9, which holds the fix below, together with ``make test-top-regress`` at a low priority beside a clean ``.ci/run``, where every case of both lists passed. The cases ran on the builds of ``make tb-build-small`` and ``make tb-build-default``, at ``-O1``. The times in the table are those of 752d9bf.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Cases
     - Result
     - CPU time
     - Wall time
   * - small
     - 13
     - 13 passed on a5cd3e9; on 752d9bf, before a drain leaf that moves on from a killed run stopped ending the next job's block unread, ``random_lagoon`` hung and the other 12 passed
     - 11.7 minutes
     - 11.1 minutes, the longest case 598 s
   * - default
     - 13
     - 13 passed on 752d9bf and on a5cd3e9
     - 13.1 minutes
     - 12.4 minutes, the longest case 389 s (``random_tied_pumice``)

On 752d9bf ``random_lagoon`` hung at the small build. Its job 0x101, four records with SLVERR on a run generation write, never completed, and the watchdog ended the case at 3,000,000 cycles. Job 0x100 was killed at cycle 7,487 while the drain of run generation read its run. The drain leaves that moved on to job 0x101's half still held the kill of the half they left for one cycle and queued the end marker of their new block unread, so job 0x101's run reached the run writer without records and was never written or reported. A moving leaf now takes the kill of its new half, an assertion in ``rh_rungen_merge`` checks that a leaf ends a block early only while its own half's slot is killed, and ``rungen_kill_leaf_move`` in ``make test-rungen`` fails without the fix.

Configuration range
~~~~~~~~~~~~~~~~~~~

``make test-range`` builds the testbench at three more configurations and runs the list ``range`` on each. Together with the shipped builds they reach both ends of every parameter range.

.. list-table::
   :header-rows: 1

   * - Build
     - FAN_IN
     - LANES
     - MAX_KEY
   * - ``wide``
     - 64
     - 8
     - 40
   * - ``shortkey``
     - 16
     - 8
     - 8
   * - ``narrow``
     - 64
     - 2
     - 16

.. list-table::
   :header-rows: 1

   * - Case
     - Checks
   * - ``range_one_pass``
     - One-pass jobs with two signed fields, a count of 1,001 and five binary64 specials.
   * - ``range_multi_pass``
     - Two passes at every build through run_log2 = 4, with 2,100 and 1,500 records.
   * - ``range_long_keys``
     - 40, 16 and 8-byte keys whose leading bytes tie for every record. Keys longer than MAX_KEY end with KEY_TOO_LONG.
   * - ``range_gather``
     - Gather with trace lengths 240, 241 and 4,097.
   * - ``range_abort``
     - An abort in mid-pass while two other jobs run and an abort in mid-gather, each completed within 4,096 cycles.
   * - ``range_bus_error``
     - SLVERR on an index-list write, DECERR on a run generation write and SLVERR on a header read, while a fourth job runs.

The range builds split the model into functions of at most 400 statements, group them into 64 files (``RANGE_GROUPS``) and compile those at ``-O0`` with two jobs (``RANGE_BUILD_JOBS``) after Verilator has exited. Verilator otherwise puts the model into as many files as it has build jobs. At 64/8/40 with one job, that single file had taken 5.9 GB in gcc after four minutes, while Verilator still held 6.5 GB. The earlier range builds were compiled with one job in that way.

The three builds and lists were run on the RTL of commit 752d9bf, each by its ``make tb-build-NAME`` and then ``make test-range`` with ``RANGE_CFGS`` naming the build, two cases at a time at a load of about 6 to 13. The peaks are the largest process as reported by GNU ``time``. At the ``narrow`` build the whole process tree, sampled every two seconds, peaked at 1.26 GB during Verilator, so its compile stayed below that. ``test-range`` is not part of CI for its build time. The ``shortkey`` and ``narrow`` builds and lists were run again on commit a5cd3e9, which holds the fix of the drain leaf kill, one build at a time beside a clean ``.ci/run``, and the times in the table are those of 752d9bf.

.. list-table::
   :header-rows: 1

   * - Build
     - Build
     - Run time of the list
     - Result
   * - ``wide``
     - 34 minutes of wall time, 38.0 minutes of CPU time, 6.48 GB peak (Verilator), 127 grouped files of C++
     - 8.2 minutes, 14.5 minutes of CPU time
     - 6 passed on 752d9bf
   * - ``shortkey``
     - 8 minutes of wall time, 11.5 minutes of CPU time, 1.91 GB peak (Verilator)
     - 1.8 minutes, 3.0 minutes of CPU time
     - 6 passed on 752d9bf and on a5cd3e9
   * - ``narrow``
     - 5.5 minutes of wall time, 7.5 minutes of CPU time, 1.24 GB peak (Verilator)
     - 3.0 minutes, 5.6 minutes of CPU time
     - 6 passed on 752d9bf and on a5cd3e9

Unit testbenches
----------------

The hardest units have testbenches of their own, each with a model written in the testbench from the specification. They run from ``make test-units``.

.. list-table::
   :header-rows: 1

   * - Target
     - Unit
     - Checks
   * - ``test-common``
     - FIFOs, register slice, arbiter, RAM wrappers
     - random push and pop with backpressure against a queue model, arbiter grants against a pointer model, both RAM wrappers on the macro models at 30 shapes (each macro type, depth and width tiling, arrays left in flops, and shapes just inside and outside the 1.25 rule) with the macro and tiling of each checked and every read compared with a reference array
   * - ``test-host``
     - ``rh_host``, ``rh_axi_rd_mux``, ``rh_axi_wr_mux``
     - register map, rings and completions against a model, four clients against a memory with reordering, window edges, a rejected burst followed by another client's burst, the per-slot flag of read requests taken and not yet sent or answered against a count at the ports, every local answer against the bursts of its client and slot at the memory, and at least one read and one write answer given while a burst of another slot of the client was there, reset in traffic, at LANES 2, 4 and 8
   * - ``test-jobseq``
     - ``rh_jobseq``
     - every validation status, window rounding for counts 1 to 17 with unaligned bases, group commands against a model, four jobs in flight, abort in every phase and the abort sweep around a completion, error kills, the completion of a killed slot held while the read multiplexer still has a request of it
   * - ``test-extract``
     - ``rh_extract``
     - every field type, size, byte order and direction, float specials, strides 1 to 65,536, only covering beats read, bus errors, kills including a sweep around the report cycle, reset in traffic, nine builds
   * - ``test-rungen``
     - ``rh_rungen``
     - all record sizes, counts around every run boundary, duplicates, backpressure, bus error, kills including a sweep up to the report cycle, no report or new request in a kill cycle, kills in the quiet cycle and one cycle either side, kills at every beat of a group and around the start of a drain with another job behind, a kill while both key input registers hold beats of the run and the second is its last, with the next job of the slot behind (``rungen_kill_queued_last_beats``), a kill in the cycle after a refused write request that is then held off for eight cycles, with the quiet checked to follow every response (``rungen_kill_refused_request``), a kill while leaves still read the job's run and another job's run is already their target, whose first write burst gets SLVERR and whose records and bus error must still come (``rungen_kill_leaf_move``), 16-record runs across a change of record size, a short last run with slow input, steady-state and end-to-end rates of eight runs of each record size and of 16- and 32-record runs, and in the eight runs of each record size no cycle in which the cut holds no sorted group while a key beat waits (``rungen_cut_gapless``)
   * - ``test-fetch``
     - ``rh_fetch``
     - leaf streams against a model with reordered reads, prefetch across groups, one run holding the smallest 48-byte records at 32/4 and 64/8, and in the same two cases a record queue filled to its bound (described below), bus error, kill, scheduler choices against a model; engine word and write granule reads against a port model of the request buffers, bank map and grant order, with every grant, credit, tag and latency and every word and granule of a live record checked, bank conflicts on one leaf, a kill with reads of the killed run buffered and at least one of them presented or in flight; a kill whose bursts the memory holds for 20,000 cycles, quiet within four cycles of the kill and before the group ahead reports, with the killed slot reused in the same leaves behind the held bursts and its records checked (``fetch_f8_l4_kill_held``, ``fetch_f16_l2_kill_held``); reads written while the ports are idle so that two ports of one class share a word, two classes meet on one bank at two rows, a class is granted past a refused lower one, and a refused read is granted when presented again in the next cycle, each counted and required (``grant_cases``); write reads at full rate with no refusal at LANES 2 and 4 (``granule_map``); all 32 engine ports on the banks of the write reads at other rows, every write read granted when presented and every engine read answered once the write reads stop (``port_priority``); the register files on their models with the read data lost in every cycle without a read, at LANES 2 and 4 (``macro_read``)
   * - ``test-write``
     - ``rh_write``, ``rh_check``
     - output byte-exact with strobes and burst rules; the granule ports served from a model of the stream buffers with the order, credit and latency of ``rh_fetch_granule_port`` (at LANES 8 a two-entry buffer per port, 40 % of grants refused at random up to the port's wait bound, credits down to 0), every read checked against its credit and the live records of its leaf; frees in run order and only once every granule of the record has been answered; kills at eight points of a group with exactly one quiet each and no write outstanding at quiet; kills in a cycle in which the group presents granule reads, with every port holding its grants for 16 cycles at LANES 8, and quiet only after every read of the slot is answered; at LANES 8 late granules, one port and later every port holding its grants for 16 and 12 cycles while a group of 48-byte records is read; the read rate of each record size in both passes over a group of full blocks, which must reach the table value of the architecture manual (Granule reads) less 5 % at LANES 4; check details for corrupted streams
   * - ``test-mtree``
     - ``rh_mtree``, ``rh_tiebreak``
     - a node and 8-way trees at LANES 2, 4 and 8 against a stable merge model, with a behavioral engine of random latency (2 to 12 and 2 to 60 cycles) and with ``rh_tiebreak`` behind a cycle model of the ``rh_fetch`` word ports (two root entries and three others per port with a registered credit, one read presented a cycle from a register, the leaf's grant seen a cycle later, a read presented again when its port has nothing else of its kind and never granted twice, the bank map of the rework, four leaf word outputs per leaf granted root first and then by port number, one read per bank and cycle with reads of one word sharing, words two cycles after the grant, and bank pairs held at any row by write reads at random, 8 % a cycle unless ``+refuse`` sets it); the directed case ``word_port`` at LANES 4 and 8: the root round trip on free banks, the root's reads ahead dropped when its end prefixes differ, slots of one context sharing a port only at LANES 8, and a kill while the root's reads are held in the request buffers, with quiet only after every one of them has returned; every reply checked against positions and settled counts computed from the full keys; requests checked for a cross prefix tie or a tied previous reply, no gap in their items and ended flags only at an input's last record; duplicates across a buffer wrap, the review cases S1, T2 and T3, back-to-back groups of different key lengths with the root stalled 70 % of the time, kills of tied groups at three points and at each cycle of a root round trip, a second kill one cycle before, in and after each unit's quiet cycle, the kill of a group whose first block waits in the last leaf's queue behind blocks of an older group while the root is held, which must be reported before the root is let go (``kill_queued``); root rates untied, tied with 24-byte and with 40-byte keys; outside ``make test-mtree``, the 32-way tree at LANES 4 (``make test-mtree-wide``) and one run holding the smallest tied 48-byte keys at 64/8 against a modeled 4 KiB buffer (``buffer_bound``, ``make test-mtree-bound``)
   * - ``test-gather``
     - ``rh_gather``
     - trace lengths 240 to 65,536 at unaligned bases, reordered reads, errors, kills, reset, gather rate

The record queue fill runs after the small run in ``fetch_f32_l4_small_run`` and ``fetch_f64_l8_small_run``. The last leaf takes three groups of empty runs and is held, so that the first end marker stays on its output, the other two empty runs wait in its run ring and no row leaves its record queue. It then takes a run of 16-byte records as long as its stream buffer, and the case fails unless every beat of that run arrives while the leaf is held. The queue then holds one row per buffer row, its bound, and the overrun assertion of ``rh_fetch_leaf`` checks that no unread row is written.

``fetch_f8_l2_macro_read`` and ``fetch_f8_l4_macro_read`` build ``rh_fetch`` as synthesis does, with ``RH_ASAP7_MACROS``, the register-file models of ``syn/models`` and a model of the clock gate, and define ``RH_MACRO_READ_LOST``, which makes the models invert their read data in every cycle without a read. The platform's own model of the register files loads unknown data instead, and neither Liberty view promises to keep the word. A leaf block refused by the testbench's leaf nodes must therefore be read again from the record queue while it waits, or the block check against the model and the assertion that a refused block does not change fail. The word banks are read in the same build.

The tree testbench is built with ``-fno-expand --unroll-stmts 100``. Verilator writes the code of each merge node once per instance, so every loop that it unrolls and every wide operation that it spells out word by word is repeated in every node. With loops of more than 100 statements kept as loops and wide operations left to library calls, the 64/8 build of ``make test-mtree-bound`` takes about 6 minutes (552 CPU seconds), where the build without them was estimated at seven CPU hours and never finished, and the 32/4 build of ``make test-mtree-wide`` about 3 minutes where it took about an hour. Both targets are part of ``make regress``.

``buffer_bound`` gives run 0 400 records and each other run 40, and it starts every run with an empty key list, so run 0 alone holds the smallest tied keys and the case has 2,920 records. A key list kept from run to run had given every run the keys of all runs before it, 106,240 records in all. In that form the case passed at 64/8 on 2999203 in about 24 minutes. It has not been run with the empty key list.

Failures that stay in the unit suite are listed in ``dv/unit/known_issues.txt``.

Measurements
------------

``make measure`` runs the list ``measure`` at the default configuration. It has a build of its own in ``build/tb-measure``, in which the per-cycle code is compiled with ``-O1`` (``MEASURE_OPT``). The compiler level changes only the speed of the simulation, never a cycle count. In the rate and changeover cases the memory answers every read after exactly 200 cycles and every write after 20 cycles, with no stalls and no reordering. The abort cases use the memory settings of the test list.

The port monitor pairs every W beat with its AW and counts a beat in the cycle in which both handshakes have taken place. The figures are taken from these beats.

.. list-table::
   :header-rows: 1

   * - Figure
     - Definition
   * - records per cycle at the root
     - The strobed bytes of the job's index-list beats divided by 4, over the cycles from its first to its last index-list beat, both included. The root is not visible at the ports, so the final pass stands for it.
   * - changeover idle cycles
     - The cycles without a W handshake between the last index-list beat of the first job and the first index-list beat of the second. Beats of run generation and completion entries in between are not idle.
   * - runs ready lead
     - The cycles from the second job's last run-generation beat to the first job's last index-list beat, printed with the changeover figure. It is positive when the runs of the second job were complete before the output of the first ended.
   * - abort cycles
     - The cycles from the end of the ABORT register write to the completion entry's beat.

Use case 3 is measured in three ways, because the idle time depends on whether the second job still has runs to generate when the first job's output ends. The lead figure shows which case a run was.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Figure
     - Target
   * - ``uc1_survey_resort_rate``
     - 32 runs of 2,048 random 8-byte keys (run_log2 = 11)
     - ``uc1_root_records_per_cycle``
     - at least 3.6
   * - ``uc2_long_keys_rate``
     - 32 runs of 1,024 24-byte keys, the first 8 bytes equal and the second word random
     - ``uc2_root_records_per_cycle``
     - at least 1.0
   * - ``uc2_second_suffix_word_rate``
     - As ``uc2_long_keys_rate``, with the first suffix word equal as well and the second suffix word random, so every request reads two suffix words
     - ``uc2_second_suffix_word_root_records_per_cycle``
     - at least 1.0
   * - ``uc2_long_keys_40_rate``
     - 32 runs of 1,024 40-byte keys, the first 8 bytes equal and the other four words random
     - ``uc2_40_byte_keys_root_records_per_cycle``
     - none, reported
   * - ``uc2_ties_of_four_rate``
     - 32 runs of 1,024 24-byte keys whose first 8 bytes take 8,192 values, so prefixes tie in groups of about four
     - ``uc2_ties_of_four_root_records_per_cycle``
     - none, reported
   * - ``uc3_changeover_ready``
     - 32,768 8-byte keys followed by 2,048 20-byte keys, so the second job's runs are ready early
     - ``uc3_ready_idle_cycles``
     - at most 256
   * - ``uc3_changeover_idle``
     - 16,384 8-byte keys followed by 8,192 20-byte keys
     - ``uc3_changeover_idle_cycles``
     - at most 256
   * - ``uc3_changeover_generating``
     - 4,096 8-byte keys followed by 16,384 20-byte keys, so the second job is still generating runs
     - ``uc3_generating_idle_cycles``
     - at most 256
   * - ``abort_mid_pass``
     - As in the test list, an abort during a merge pass while two other jobs are in flight, and an abort during gather of a job running alone
     - ``abort_mid_pass_cycles``, ``abort_mid_gather_cycles``
     - at most 4,096 each
   * - ``uc4_abort_gather_busy``
     - An abort during gather of 600 traces of 700 bytes while jobs of 6,000 and 4,000 records are in flight
     - ``uc4_abort_gather_busy_cycles``
     - at most 4,096

The use case asks for suffixes that differ in the second word. ``uc2_long_keys_rate`` takes this as the second word of the key, which is the first suffix word, and ``uc2_second_suffix_word_rate`` as the second word of the suffix, so both readings are measured against the target.

Every measurement is also checked for exact output, as in the test list.

Changeover timeline
~~~~~~~~~~~~~~~~~~~

The probe ``rh_tb_timeline`` (``dv/tb/rh_tb_timeline.sv``) is bound to ``rh_top`` in every top-level build and needs no change to ``tb_top``. When a job's first index-list beat leaves ``rh_write`` after the final pass of another job, the probe prints a block of ``TIMELINE`` lines to the simulator log of the case (``sim.log`` in the case folder). Each line gives the cycle of one event and its distance in cycles from the previous job's last index-list beat at ``rh_write``, negative when the event came first. The events are the new job's first token at each unit and, for reference, the last read burst, the root end marker, the last AW and the last write response of the previous job. A read burst or an AW is counted once when the unit raises it and again when the multiplexer grants it, because a multiplexer holds a client's first request under a new slot until all earlier bursts of that client are answered. The last line is the longest wait at any one leaf from the previous job's last burst there to the new job's first burst there.

The table shows ``uc3_changeover_ready`` before and after the cause was fixed. In the first column the issuer of ``rh_jobseq`` still waited for ``rh_check`` to take the second job's check command before it sent that job's final-pass group commands. ``rh_check`` takes a command only when it has checked the previous job's output, so the group commands reached ``rh_fetch`` and ``rh_write`` 9 cycles before the first job's last beat, and the full fill of the new pass (read latency, one 1 KiB burst per leaf, tree and writer) showed as idle write cycles. The second column was measured after the issuer stopped waiting, with the slot in the AXI ID, the multiplexers' hold and the current run generation.

.. list-table::
   :header-rows: 1

   * - Event
     - Before (cycles)
     - After (cycles)
   * - last read burst of the first job
     - -1,438
     - -796
   * - end marker of the first job at the root
     - -24
     - -24
   * - last AW of the first job
     - -19
     - -19
   * - last write response of the first job
     - not printed
     - +23
   * - group command taken by ``rh_fetch`` and ``rh_write``
     - -9
     - -9,659
   * - check command taken by ``rh_check``
     - -15
     - -15
   * - first read burst requested, granted
     - +1
     - -5,273, -4,779
   * - first beat into a stream buffer
     - +208
     - -4,572
   * - first record at the root
     - +740
     - -22
   * - first AW of ``rh_write`` requested, granted
     - +748
     - -12, +24
   * - first W beat of ``rh_write``
     - +753
     - +29
   * - longest wait at one leaf for the first burst
     - 2,309
     - 5,196

After the fix the second job's group commands are taken while the first job's final pass runs, its records wait in the stream buffers and reach the root two cycles after the first job's end marker, and ``rh_check`` takes the new check command 15 cycles before the first job's last beat, without a drain. The remaining 28 idle cycles (``make measure``) are the writer's first AW, which the write multiplexer holds until the first job's last write response arrives 23 cycles after its last beat. The read multiplexer's hold costs more in throughput than in idle time: the second job's first read waited 494 cycles, the first job's later reads queued behind it in ``rh_fetch``, and every change of slot on the fetch client then waited for a full read round trip. In the same case measured just before the hold was added, the first job's last index-list beat came 4,812 cycles earlier. The wait at one leaf is the time until its stream buffer has room for a full burst, which only the first job's frees provide.

In ``uc3_changeover_idle`` and ``uc3_changeover_generating`` the second job's group commands are taken 34 cycles after its last run-generation beat, and its first W beat follows 759 and 762 cycles later: 207 cycles to the first read data, 532 cycles until every leaf has received its first 1 KiB burst and the root has a record, and the writer. The rest of the idle time is run generation, which ends 5,096 and 15,537 cycles after the first job's output.

Results
~~~~~~~

The figures below were measured by ``make measure``. The data of a case are generated from its name, and the simulator ran with ``+verilator+seed+7``. A figure that misses its target is listed in ``dv/tests/known_issues.txt``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Result
     - Outcome
   * - ``uc1_root_records_per_cycle``
     - at least 3.6
     - 3.8947 (65,536 indexes in 16,827 cycles)
     - met
   * - ``uc2_root_records_per_cycle``
     - at least 1.0
     - 0.1967 (32,768 indexes in 166,566 cycles)
     - missed
   * - ``uc3_ready_idle_cycles``
     - at most 256
     - 28 (gap 28, lead 9,693)
     - met
   * - ``uc3_changeover_idle_cycles``
     - at most 256
     - 3,359 (gap 5,888, lead -5,096)
     - missed
   * - ``uc3_generating_idle_cycles``
     - at most 256
     - 8,651 (gap 16,332, lead -15,537)
     - missed
   * - ``abort_mid_pass_cycles``
     - at most 4,096
     - 189
     - met
   * - ``abort_mid_gather_cycles``
     - at most 4,096
     - 79
     - met
   * - ``uc4_abort_gather_busy_cycles``
     - at most 4,096
     - 158
     - met

Every index list, completion and scratch region of these cases matched the model, and no design assertion fired. Both other jobs of ``uc4_abort_gather_busy`` completed after the aborted one and were exact. In ``abort_mid_pass`` the gather abort is taken with no other job in flight, so the mid-gather part of use case 4 rests on ``uc4_abort_gather_busy``.

Known issues
------------

``dv/tests/known_issues.txt`` lists failures that stay in the suite. Each line gives a case (or ``*``), a configuration (or ``*``), a pattern and the reason. A failing case is reported as KNOWN-FAIL, and does not fail the target, only when every one of its failure lines matches a pattern listed for it, so a new failure in the same case still fails.

Build and run time
------------------

The test builds are compiled with ``-O0`` (``TB_OPT``), because the generated model of the default configuration is about 80 MB of C++. ``TOP_JOBS`` (cases run at once) and ``TB_BUILD_JOBS`` (compile jobs per build) default to a quarter of the cores reported by ``nproc``, and at least one, because CI runs several targets at once. ``.ci/run`` runs make with three quarters of the cores. On a shared machine with a load of about 18, the default build took 11.5 minutes and the small build 4 minutes, and ``survey_shot_order`` ran for about 250 seconds at the default configuration. The ``test-top`` list therefore runs well past five minutes at the default configuration.

The measurement build splits the C++ into up to 24 groups and compiles them with 6 jobs. At ``-O1`` it took about three minutes. At ``-O2``, gcc ran for more than 25 minutes on one generated file without finishing, which is why ``-O1`` is the default. ``make measure`` then ran its seven cases in 81 seconds, two at a time. The longest, ``uc2_long_keys_rate`` (204,924 cycles), took 64 seconds with its generation and check, and ``uc1_survey_resort_rate`` (89,384 cycles) took 34 seconds.

Formal verification
-------------------

Two parts of the merge phase are checked with SymbiYosys: a merge node (``rh_mtree_node`` with its select, window and network) and the refill scheduler (``rh_fetch_sched``). Each harness is plain SystemVerilog read by Yosys through ``read_slang``. Helper state is kept in ordinary registers and every property is an immediate assertion. The same properties are also written as concurrent SVA in checker modules for the two RTL modules, and a Verilator testbench runs them with random stimulus. ``make formal`` runs the proofs and the Verilator run, and it fails unless every run reports PASS. A missing ``sby`` or ``verilator``, an error, a time-out (1,200 s per run, ``FORMAL_TIMEOUT``) or an undecided proof fails the target.

Merge node
~~~~~~~~~~

The harness ``formal/node/rh_mtree_node_harness.sv`` instantiates the node at FAN_IN 8, LANES 2 and MAX_KEY 16, with the queue depth (5) and reserve (4) that ``rh_mtree`` uses at two lanes. The node instance and the input rules are kept in ``formal/node/rh_mtree_node_stimulus.svh``, which the harness without tie replies includes as well. The inputs are free except for the following rules:

- Reset is asserted in the first cycle only, and ``dead_i`` is tied low.
- Both inputs carry one slot, chosen freely. The key lengths of all slots are free constants, and that of the slot in use is 1 to 16 bytes. A length above 8 bytes lets prefixes tie and brings in the tie path.
- Each input carries one run id, chosen freely, and the two ids differ.
- A block holds two records. Bits 63 to 4 of every prefix are tied to zero, which gives 4-bit prefixes. Every real record also has a 2-bit suffix, free when the record enters and zero for keys of at most 8 bytes. The full key is the prefix followed by the suffix.
- Within a group, the real records of an input have non-decreasing full keys. The sequence steps by one from each real record of an input to the next, across groups as well, as for 16-byte records in one stream buffer. Pads close the group, and after the first pad every record of the group is a pad. Pad fields are free apart from the prefix width.
- End markers and ``out_room_i`` are free.

The harness keeps a model of the stream buffers: the full key of each real record, by input and by the low 5 bits of its sequence. An assertion in the ``count`` run shows that no entry is overwritten while the node still holds its record.

The tie model ``formal/node/rh_mtree_tie_model.sv`` stands for ``rh_tiebreak`` as the tie path in the architecture manual specifies it. It accepts a request when a free choice allows and no request of the node is in flight. At acceptance it reads the full key of every valid item from the buffer model and computes the reply: the rank of each valid item is its position in the merged order of the request by full key and then run id, ``settled_a`` and ``settled_b`` count the items up to the earlier of the two last items (an input whose ``a_ended`` or ``b_ended`` flag is set has no last item), ``tied`` is set when some cross pair has equal prefixes, and node, slot and tag are copied. Ranks of invalid items are free. The reply is given after a free delay of at least one cycle, on a freely chosen engine, and every other engine may carry a free reply addressed to another node.

One record is watched. Its input and sequence are free constants, and the harness records its prefix and its group when it enters. One group is watched for the record totals.

The node is checked where records leave its windows, that is at each step of the select. A step passes the two windows to the merge network, which returns the two records with the lowest compare keys, in key order. The ``network`` run proves this of ``rh_mtree_network`` alone, for any two windows that are each sorted by compare key with distinct keys, together with the valid and side data three cycles later. The ``select`` run proves that every step meets that condition and that the records the step takes have lower compare keys than those it leaves. The block that leaves the node is therefore the taken records in compare-key order, and the end marker and slot are those of the close, so the assertions below, made on the taken records, hold at the node output three cycles later.

.. list-table::
   :header-rows: 1

   * - Run
     - Property
     - Assertion
   * - ``count``
     - Nothing lost, duplicated or changed
     - The watched record is taken at most once, in its own group and with its own prefix. When its group closes, it has been taken exactly once. When the watched group closes, the records taken equal the records of both inputs up to that group.
   * - ``count``
     - End markers
     - Closes never outnumber the end markers of either input, and the watched group closes only after both inputs ended it.
   * - ``count``
     - Buffer model
     - No block enters while more than 30 records of its input are held.
   * - ``order``
     - Order
     - The taken records, in compare-key order and following the last record taken in the group, are in the order pad flag, full key, run id, sequence (modulo), so ties go to the suffix, then the run id, then the sequence.
   * - ``order``
     - Slot
     - Every step and close carries the input slot.
   * - ``order``
     - Tie requests
     - No request while one is in flight, only for keys longer than 8 bytes, and the valid items are a prefix of each half, starting with a valid item, from the input's own run with consecutive sequences.
   * - ``select``
     - Network input
     - At every step each window is sorted by compare key, the keys of the two windows differ, and the taken records sort below the rest.
   * - ``network``
     - Merge network
     - Three cycles after an input, the output is valid with the input's side data and holds the two records of the lowest keys in key order.

Merge node without tie replies
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A second harness, ``formal/untied/rh_mtree_node_untied_harness.sv``, includes the same node instance and input rules at MAX_KEY 8 with a queue depth of 7, and reaches further in time. Its tie replies are tied off, and with keys of at most 8 bytes no prefix tie needs a reply. It checks at the node output that records leave in order (``untied order``), that a watched record leaves exactly once in its own group and the records of a watched group leave in full (``untied count``), and it covers a second group's end marker (``untied cover``).

Refill scheduler
~~~~~~~~~~~~~~~~

The harness ``formal/refill/rh_fetch_sched_harness.sv`` instantiates the scheduler with four leaves and 64-bit keys, and beside it ``formal/refill/rh_fetch_issue_model.sv``, a model of the parts of ``rh_fetch`` and ``rh_fetch_leaf`` that issue a burst. Eligibility, urgency and keys of every leaf are free in every cycle. The model registers each leaf's eligibility as its offer and issues the current pick only when the picked leaf offers. After an issue it waits out a cool-down of ``SchedLatency`` cycles (3 at four leaves, 4 at FAN_IN 8 and 5 at FAN_IN 32), which covers the scheduler pipeline and the cycle in which the leaf applies the issue, as in ``rh_fetch``. Whether the bus takes a ready issue is free. Because eligibility is free, the leaf's late update needs no model of its own. The offer and cool-down registers sit inside the state updates of the two RTL modules, so the model restates them rather than instantiating them. The harness and the concurrent checker ``rh_fetch_sched_props`` keep their steady-bus flag, latency and stale-sample books and wait counters in one module, ``formal/refill/rh_fetch_sched_books.sv``, so the proof and the Verilator run count the same events.

A leaf waits while it is eligible and urgent (its buffer holds no unconsumed record, or its run has received nothing yet). For each leaf one counter counts the issues to other leaves while it waits and another counts the cycles, and both clear when the leaf is issued or stops waiting. The cycle bound holds only while the environment is steady, that is, from reset on the bus has taken every issue and no leaf has lost its eligibility except in the two cycles after its own issue. A leaf whose slot is killed, for example, loses its eligibility without an issue. The harness therefore keeps a flag that clears for good at the first cycle that breaks the rule, and the cycle assertion is checked only while the flag is set.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertion
   * - Pipeline latency
     - The pick is valid exactly when some leaf was eligible two cycles earlier (the scheduler latency at four leaves).
   * - Exact picks
     - No issue uses a pick made from eligibility sampled in the cycle of the previous issue or the next cycle, before the leaf applied that issue.
   * - Bound in decisions
     - A waiting leaf sees fewer than 4 issues to other leaves, so it is issued within four decisions.
   * - Bound in cycles
     - While steady, a waiting leaf waits fewer than 16 cycles, so it is issued no later than the 16th cycle of its wait.

The cover run reaches 3 issues to other leaves at step 12 and, while steady, 15 cycles of waiting at step 19, so both bounds are exact. The bound of four decisions is the one proven for the caller before the fetch timing rework. Decisions are now at least ``SchedLatency`` + 1 cycles apart, one cycle more than before: 4 cycles at four leaves, 5 at FAN_IN 8 and 6 at FAN_IN 32. The cycle bound at four leaves is the four decisions at that spacing. The same count gives 40 cycles at FAN_IN 8 and 192 at FAN_IN 32, which were not proven. A ``prove`` run of the harness at eight leaves, started by hand with ``sby``, was stopped undecided after 30 minutes of wall time, with abc pdr at frame 33, so ``make formal`` proves the four-leaf harness only.

Each kind of fault was planted in a copy of the files and the ``prove`` run repeated on the copy, with the following results:

.. list-table::
   :header-rows: 1

   * - Fault
     - Failed assertion
   * - Cool-down one cycle longer
     - Bound in cycles, at step 24
   * - Cool-down one cycle shorter, as before the rework
     - Exact picks, at step 6
   * - Rank without the round-robin offset, so the leaf issued last wins ties
     - Bounds in decisions and in cycles, at step 18

``make formal-sva`` also failed on each of the three copies, on the cycle bound, on exact picks and on the decision bound in that order. A cool-down one cycle shorter keeps both bounds. The extra cycle only makes the picks exact, as the leaf needs that cycle to apply its issue.

The bounds apply to waiting leaves only. An eligible leaf that still holds records can be passed over for as long as other leaves report smaller keys, since the rule serves the earliest deadline first.

Results
~~~~~~~

The figures below were measured by ``make formal FORMAL_JOBS=2`` on a shared machine with a load average of 13 to 17 on 8 cores. CPU time is the process time that ``sby`` reports for the run and its solvers. The ten runs took 189 s of wall time and 299 s of CPU time, the Verilator run included. Depths count the reset cycle as step 0.

.. list-table::
   :header-rows: 1

   * - Run
     - Engine
     - Result
     - Depth
     - CPU time
     - Wall time
   * - ``node order``
     - smtbmc yices
     - PASS, bounded
     - 7 cycles
     - 93 s
     - 109 s
   * - ``node select``
     - smtbmc yices
     - PASS, bounded
     - 7 cycles
     - 15 s
     - 20 s
   * - ``node count``
     - smtbmc yices
     - PASS, bounded
     - 7 cycles
     - 26 s
     - 29 s
   * - ``node network``
     - smtbmc yices
     - PASS, unbounded (induction)
     - 5 cycles
     - 5 s
     - 4 s
   * - ``node cover``
     - smtbmc yices
     - PASS
     - 20 cycles
     - 43 s
     - 47 s
   * - ``untied order``
     - smtbmc yices
     - PASS, bounded
     - 10 cycles
     - 18 s
     - 19 s
   * - ``untied count``
     - smtbmc yices
     - PASS, bounded
     - 9 cycles
     - 16 s
     - 17 s
   * - ``untied cover``
     - smtbmc yices
     - PASS
     - 12 cycles
     - 13 s
     - 15 s
   * - ``refill prove``
     - abc pdr
     - PASS, unbounded
     - none
     - 29 s
     - 31 s
   * - ``refill cover``
     - smtbmc yices
     - PASS
     - 30 cycles
     - 2 s
     - 3 s

The first step of the select can come in step 4, and a group can close in step 5. The node proofs therefore cover the first three steps and closes after reset, which includes one group that closes and the next one starting, and tie requests that are raised and accepted. They do not cover a step that takes records settled by a tie reply: a reply can be applied in step 6 at the earliest and its records taken in step 7. On this design the solvers slow down sharply with depth. abc bmc3 reached step 8 of an earlier version of ``order``, checked at the node output, after 240 s for that step alone. Two complete groups with a tie reply need 16 cycles, as the cover run shows, so they are left to the Verilator run of the same properties.

Each bounded task was also run once with ``sby`` on a copy of its ``.sby`` file with a larger depth, at a load average of about 20, and stopped by a wall-clock limit. This was not done by a make target. The table gives the deepest depth reached within about ten minutes of CPU time and the CPU time of ``sby`` and its solver when it was reached.

.. list-table::
   :header-rows: 1

   * - Run
     - Depth reached
     - CPU time
     - Next depth
   * - ``node order``
     - 7 cycles
     - 116 s
     - not reached after 611 s
   * - ``node select``
     - 8 cycles
     - 171 s
     - not reached after 522 s, when the run was stopped
   * - ``node count``
     - 8 cycles
     - 221 s
     - not reached after 981 s
   * - ``untied order``
     - 11 cycles
     - 72 s
     - not reached after 767 s
   * - ``untied count``
     - 10 cycles
     - 86 s
     - not reached after 748 s

These depths were reached on the node with shifted stagings. On the node with input stores, ``make formal-proofs FORMAL_JOBS=2`` passed all ten runs at the depths of the first table (``node order`` in 113 s of wall time), and ``node order`` was run once more in the same way with a depth of 10 under a wall-clock limit of 1,500 s. It passed steps 0 to 6 (7 cycles) after 92 s, and step 7 was still undecided when the limit stopped it 1,401 s later, so the bounded proof of the new node reaches 7 cycles, as before.

The cover run reaches the following points:

.. list-table::
   :header-rows: 1

   * - Cover point
     - Step
   * - The end marker of the second group leaves the node after a tie reply was taken, and both groups carried real records
     - 15
   * - The second group closes at the select after a tie reply was taken
     - 11
   * - A step takes two real records with equal full keys after a tie reply
     - 7

Induction on the node with the tie model is the task ``induct`` of the node proof (``make formal-induct``, outside ``make formal``). It asserts the properties of the order, select and count tasks together, and invariants of both input stores: one-hot pointers, per-bank row selects that follow their pointer, the head ``count`` records before the tail and ``settled`` records before the settle pointer, at most 2 x ``w`` + ``lanes`` - 1 records held, and the group's slot and key length in every started store and in every block of the input queue. At depth 8 the induction step fails in about a minute, on the order of a taken record against the last record taken, and the base case was stopped undecided at step 8 by the 20-minute limit after passing steps 1 to 7. The store reduces the pointer part of an unbounded proof to these few lines, because every record keeps one bank and row while it is held. The rest is still missing: invariants that tie the stored records to the harness books (group numbers, consecutive sequences, sorted full keys), the ranks of settled records to their positions in the true merge counted from ``consumed``, the items of an outstanding request and the held reply of the tie model to the unsettled records at the same store positions, and the taken records in the network to the output books.

Concurrent SVA
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Checker
     - Module
     - Checks
   * - ``rh_mtree_node_props``
     - ``rh_mtree_node``
     - Per group, the count and an order-independent sum of the records out equal those of the two inputs at the end marker, the count out never exceeds the count in, both inputs have ended the group, and records leave in the order pad flag, full key, run id, sequence. Bookkeeping stops at a kill and restarts when the node holds nothing. A tie request is checked against the key length of its slot, is never raised while one of the node is in flight, and carries valid items that form a prefix of each half, start with a valid item and are consecutive records of one run.
   * - ``rh_fetch_sched_props``
     - ``rh_fetch_sched`` with ``rh_fetch_issue_model``
     - The four assertions of the refill harness, on the same books (``rh_fetch_sched_books``): pipeline latency, exact picks, the bound in decisions, and the bound in cycles while steady.

Both checkers are instantiated in the testbench. The node checker needs the suffix of each output record for the order of tied keys, which only the testbench knows, and the scheduler checker needs the bus readiness of the issue model. The testbench ``formal/sva/tb_rh_formal_props.sv`` drives one node at the harness configuration (queue depth 5) and two four-leaf schedulers, each with its own issue model, for 100,000 cycles. Groups alternate between a slot with 8-byte keys and a slot with 16-byte keys, whose 4-bit prefixes tie often and carry a 2-bit suffix, and sequences run on across groups. A behavioral tiebreak engine answers each request from the testbench's key table after 1 to 8 cycles on a random engine, and the other engines carry random replies to other nodes. Output room is random. The leaf states and the bus of the first scheduler are random, and leaf states change slowly, so that waiting leaves often see several decisions. The second scheduler is steady: its bus takes every issue, and a leaf drops its eligibility only in the cycle after its issue, so its cycle bound is checked for the whole run. The run fails unless at least 100 groups, 1,000 records, 1,000 tie replies and 1,000 decisions of each scheduler pass, and unless the steady scheduler stayed steady. The last run gave 4,927 groups, 91,296 records, 5,636 tie replies settling 36,413 records, 21,366 decisions of the random scheduler, and 24,941 decisions of the steady one, with waits of up to 15 cycles.

Coverage
--------

``make coverage`` measures both shipped builds, small (FAN_IN 8, LANES 2, MAX_KEY 24) and default (FAN_IN 32, LANES 4, MAX_KEY 40), each on its own (``make coverage-small``, ``make coverage-default``). For each build it compiles the top-level testbench with Verilator line and user coverage, runs the ``top`` list, merges the coverage files and reports line and branch points per RTL file. A build fails below 90 % of lines or of branches, and on any cover bin of ``dv/tb/rh_tb_cover.sv`` that no case hits, unless the bin is excluded or the miss is listed in ``dv/tests/known_issues.txt``. It always fails when a step cannot run or its output cannot be parsed. Unit testbenches are not part of the figure.

Exclusions are listed with their reasons in ``dv/coverage_exclusions.txt``, by function for RTL lines and by bin, optionally for named builds only, for cover bins. Every exclusion must match a point, or the report fails.

.. list-table::
   :header-rows: 1

   * - Build
     - Lines
     - Branches
     - Cover bins
   * - default
     - 96.4 %
     - 96.1 %
     - 94 of 94 hit, 2 excluded
   * - small
     - 95.3 %
     - 96.6 %
     - 94 of 94 hit, 1 excluded

The figures were measured by ``make coverage-default`` and ``make coverage-small`` in a clean run of ``.ci/run`` on the current tree. Two cover bins are excluded. WINDOW_FAULT only follows a request outside the job's windows, which the design never issues, and the guard's rejection path is run in ``make test-host``. At FAN_IN 32 a third merge pass needs more than 1,024 runs, which no case of the list ``top`` reaches at the default build.

``make coverage-regress``, part of ``make regress``, counts the ``top`` cases of the default build together with the list ``regress``, whose ``three_pass_short_runs`` hits the three-pass bin, so that bin is not excluded there. On the RTL of commit 752d9bf it gave 97.1 % of lines and 96.7 % of branches, with 95 of 95 bins hit and WINDOW_FAULT excluded. ``make coverage-default`` on the ``top`` cases of the same run gave 97.1 % and 96.5 %.

The coverage build of the default configuration is the heaviest step of CI. On this machine, shared with other runs at a load of about 14 on 8 cores, its Verilator build took 205 s with two jobs, and its 22 cases took 1,348 s one at a time, the longest 178 s (``abort_behind_end_marker``), and 842 s two at a time. The small build took 146 s to compile and 441 s in all with two jobs. Both builds run side by side under ``make -j``, each with half of ``nproc`` jobs for compiling and for cases (``COV_JOBS``).

Mutants
-------

``dv/mutants/mutants.tsv`` is a table of deliberate test bugs. ``dv/mutants/draw.py`` drew each row's line with ``shuf`` from a fixed random source, half from control lines, and picked its fault from a fixed list of operators. Each row names the test that must catch it. ``make mutants`` applies every row to its own copy of the committed tree and runs that test. A build error is no kill, and a survivor fails the target unless it is waived (at most two, with reasons, in ``dv/mutants/waivers.tsv``) or listed in ``dv/unit/known_issues.txt``.

A row whose line moves with a change to its file follows the line, and a row whose line is gone leaves the table. When the input store replaced the shifted staging of ``rh_mtree_window``, M19 followed its line, and a draw over ``rh_mtree_window.sv`` and ``rh_mtree_queue.sv`` added M45 to M48. They ran through ``dv/mutants/run.sh`` against ``test-mtree-f2l4``, one row at a time on a loaded machine:

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Result
     - Wall time
     - CPU time
   * - M45
     - elaboration check of the queue depth
     - survived
     - 61 s
     - 90 s
   * - M46
     - ``group_dead`` of the input store
     - killed, wrong record order at the tree output
     - 55 s
     - 84 s
   * - M47
     - carry of the pointer advance into the head row
     - killed, pointer assertion of the input store
     - 54 s
     - 90 s
   * - M48
     - enable of a store row's gated register
     - killed, monotone assertion of the select
     - 84 s
     - 103 s

M45 moved the check from ``Depth < 2`` to ``Depth <= 2``. Every queue in the tree has a depth of 5 to 7, where neither version elaborates the check, and at a depth of 2 the copy would not build, so no test could kill it. It left the table when the node's queue and the run generation queue, which were the same clock-gated FIFO, became one module, ``rh_fifo_gated`` (now ``rh_fifo`` with ``GatedEntries`` set), because its line is gone. The rows M19, M21, M33 and M34 of the tree were run again in the same way on the input store and were killed in 57 to 84 s each.

When the engines moved to word ports and ``rh_fetch`` and ``rh_write`` to word banks, word ports and granule ports, M32 (``rh_tiebreak_engine.sv``), M37 (``rh_tiebreak_context.sv``), M41 (``rh_tiebreak_port.sv``) and M42 (``rh_fetch_row_select.sv``) left the table with their lines, and M16, M17 and M24 followed theirs. A draw over ``rh_tiebreak_context.sv`` added M49 to M51 against ``test-mtree-f8l4``. A draw over the word port, bank, leaf output and granule port files of ``rh_fetch`` added M52 to M54 against ``fetch_f16_l4_random``, and one over ``rh_write_read.sv`` added M55 and M56 against ``write_l8``. The last five ran through ``dv/mutants/run.sh``, side by side on a loaded machine:

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Result
     - Wall time
     - CPU time
   * - M52
     - root credit of an engine word port
     - killed, credit assertion of the word port
     - 437 s
     - 110 s
   * - M53
     - reset of a leaf word output
     - killed, stage tag assertion of the leaf output
     - 436 s
     - 108 s
   * - M54
     - bank address of a beat word
     - killed, wrong word on an engine port
     - 436 s
     - 109 s
   * - M55
     - source row of a granule in a read step
     - killed, record freed before its granules arrived
     - 148 s
     - 42 s
   * - M56
     - granule count of a record size
     - killed, record freed before its granules arrived
     - 197 s
     - 45 s

M54 left the table when the beat writes of ``rh_fetch_bank`` took each bank's word from a table formed at elaboration, because its line is gone. M52 left the table with the credit line of ``rh_fetch_word_port`` when the grant of the engine word ports was registered.

When the leaf's descriptor queue came to be written in place, M16 left the table with its line. When the leaf's output stage was removed, M53, on the reset of its slot tags, left with its line, and M17 followed its line in ``rh_fetch.sv`` when the shared decode moved there.

A draw over the word port, bank and granule port of ``rh_fetch`` added M57 to M60 against ``fetch_f8_l4_grant_cases``, and one over its leaf and leaf output added M61 and M62 against ``fetch_f16_l4_random``. M57 and M60 survived the test they were drawn with, because it runs at LANES 4. M57 sits in the granule request buffer, which is built at LANES 8 only, and M60 changes the half select of the granule reads, which at LANES 4 takes a bank of one word either way. Both now name ``fetch_f8_l8_random``. M60 is killed there. M57 survives it as well and is waived, because the head pointer it moves is never read while the buffer is empty. The rows ran through ``dv/mutants/run.sh``, two at a time on a loaded machine, together with M17, M19, M46 and M48, whose lines had moved:

.. list-table::
   :header-rows: 1

   * - Row
     - Test
     - Result
     - Wall
     - CPU
   * - M57
     - ``fetch_f8_l4_grant_cases``, then ``fetch_f8_l8_random``
     - survived both, waived
     - 40 s, 62 s
     - 63 s, 77 s
   * - M58
     - ``fetch_f8_l4_grant_cases``
     - killed
     - 46 s
     - 60 s
   * - M59
     - ``fetch_f8_l4_grant_cases``
     - killed
     - 44 s
     - 55 s
   * - M60
     - ``fetch_f8_l4_grant_cases`` and ``fetch_f8_l4_granule_map`` (survived), then ``fetch_f8_l8_random``
     - killed
     - 45 s
     - 75 s
   * - M61
     - ``fetch_f16_l4_random``
     - killed
     - 77 s
     - 90 s
   * - M62
     - ``fetch_f16_l4_random``
     - killed
     - 58 s
     - 81 s

When the dispatcher, the group table and the run entries of a leaf moved into modules of their own, M17 followed its line into ``rh_fetch_groups.sv``, where the ready of the command port is an input (``cmd_ready_i``) and the fault is the same change of ``&&`` to ``||``, and M61 followed its line within ``rh_fetch_leaf.sv``. The fetch rows then ran again through ``dv/mutants/run.sh`` on the commit of the move, one at a time beside other runs. M17 (``fetch_f8_l2_random``, 162 s), M58 and M59 (``fetch_f8_l4_grant_cases``, 31 s and 32 s), M60 (``fetch_f8_l8_random``, 41 s), M61 and M62 (``fetch_f16_l4_random``, 52 s and 59 s) were killed, and M57 survived ``fetch_f8_l8_random`` as before and stays waived.

When the types that ``rh_fetch`` hands to its leaves and the record and item types of ``rh_rungen`` moved into ``rh_fetch_pkg`` and ``rh_rungen_pkg``, M39 followed its line to line 357 of ``rh_rungen.sv``, its text unchanged. M39, M57 and M61, whose files changed with that move, the direct use of the leaf's beat inputs and the one-hot leaf of the granule ports, ran again through ``dv/mutants/run.sh``, one at a time, on the commit of the granule port change. M39 (``test-rungen-lanes2``, 27 s) and M61 (``fetch_f16_l4_random``, 49 s) were killed, and M57 survived ``fetch_f8_l8_random`` as before and stays waived.
