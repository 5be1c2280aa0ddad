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
     - AXI4 slave over a sparse byte memory. Random or fixed latency per burst, reordering across IDs with order kept within an ID, read data of different IDs interleaved beat by beat as an option, random stalls on AR, R, AW, W and B, SLVERR or DECERR injection by address range or rate, for reads, writes or both, or on the nth burst of one client that starts inside a range (on one read beat or on every beat), a patch of up to 64 bytes that is written into memory when the first read overlapping a given range is accepted, and a hold of the read bursts of one slot (see Read hold). It checks INCR bursts of full, beat-aligned beats, at most 1 KiB, no 4 KiB crossing, WLAST on the last beat, AxCACHE and AxPROT zero, and stable payload while VALID waits for READY.
   * - ``rh_host_model``
     - ``dv/tb/rh_host_model.sv``
     - AXI4-Lite register driver, descriptor ring writer and completion ring reader. Completions are serviced on ``irq_o``, with a poll every 256 cycles as a fallback.
   * - ``rh_port_monitor``
     - ``dv/tb/rh_port_monitor.sv``
     - Window and strobe checks on every request and write beat, completion detection and output-rate bookkeeping. When a case asks for it, it prints every descriptor read and completion entry with its address.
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
     - Error unless the job was aborted or received an error response, completed, held a slot at its completion entry, and issued at least one AR under that slot before the entry. The counts are printed as a ``QUIET`` line.

A hold that has taken no burst by its end or release is an error (HOLD_EMPTY), and so is a release that finds no burst still held (HOLD_RELEASE), so a case cannot pass without the late data it is meant to exercise. Every held burst is printed as a ``HOLD`` line with its cycle, ID, address and the cycle it is held until, and a release as a ``RELEASE`` line with the number of bursts it released. An ``await`` step with ``"or_limit": true`` goes on to the next step at its limit instead of ending the case, so that a release still comes when the awaited writes are stuck behind a held burst of the same ID.

Gated errors
~~~~~~~~~~~~

An error placed on the nth burst of a client can be gated, so that its response reaches the port in a cycle that the script chooses. A gated burst is held in the memory from its AR or AW. Once its latency has run out and no older burst of its ID is left, the memory marks it ready. The script then gives it a cycle, and the memory presents the response (the error beat of a read, or the B of a write) one cycle earlier, past any random stall and ahead of other bursts, so that its handshake falls in that cycle. A read burst of another ID that is under way is interleaved, as AXI4 allows. Cases without a gated error are unchanged.

Cycles are those of the port monitor, in which an ABORT is matched at the edge at which the host sees its write response. Before it writes the ABORT, the ``abort_at_error`` step times a write to the undefined address 0xFF0 and places the error response relative to the ABORT from that figure. Every presented response is printed as an ``ERRGATE`` line with its cycle. A gated error that is never presented is an error (ERRGATE), and so is one that is not ready in its cycle.

.. list-table::
   :header-rows: 1

   * - Case step
     - Script line
     - Effect
   * - ``{"do": "error_burst", ..., "gate": "head"}``
     - ``ERRNTH ... 1``
     - Gates the error of the step under the name given. With ``"tail": 1024`` only bursts that start in the last KiB of the window count.
   * - ``{"do": "abort_at_error", "job": 0, "error": "head", "offset": -3}``
     - ``ABORTERR 100 0 -3 200000``
     - Waits until the gated error is ready and writes ABORT for the job so that the error response comes ``offset`` cycles after the ABORT is matched. Prints an ``ABORTERR`` line with both register write times and the cycle of the match.
   * - ``{"do": "error_pair", "errors": ["head", "queued"], "spacing": 1}``
     - ``GATEPAIR 1 0 1 200000``
     - Waits until both gated errors are ready and presents them ``spacing`` cycles apart, the first one first. Prints a ``GATEPAIR`` line with both cycles.
   * - ``{"do": "abort_miss", "job": 0}``
     - ``R 018``, ``W 018 4``
     - Reads IRQ_STATUS for the checker and clears bit 2.
   * - ``{"do": "drained"}``
     - ``DRAINED``
     - Error unless every burst seen at the port has been answered, every AW has all its W beats and every W beat its AW, and the memory holds no transaction.
   * - ``{"do": "error_during_rungen", "job": 0, "within": 65536}``
     - none
     - The checker fails the case unless the job's first error response came after some of its run bytes and before the first ``within`` of them.

``rh_check.py`` fails a case in which an ABORT lands at another offset from its error response than the case asks for, in which two paired responses are not ``spacing`` cycles apart or are not the first error response of their job, or in which the count of ``DRAINED`` lines differs from the script's.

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
     - After the completion entry of an aborted job, or of a job that received an error response, no AR or AW of a block client carries that job's slot until a request of the slot fits only the windows of another job in flight.
   * - Slot order
     - A client issues a burst under one slot only while none of its bursts with the same tag under another slot is outstanding on the same channel pair. A burst is outstanding from its AR until its last R beat, or from its AW until its B. Every R last beat and B answers an outstanding burst of its ID.
   * - Write strobes
     - Every strobed byte lies inside the exact extent of a write window of a job in flight, or inside the exact completion ring area for client 0.

The AXI ID carries the job's slot in bits 9:8 above the client and its tag. The monitor binds a slot to the job whose windows hold the slot's first request, and from then on checks every request of that slot against that job's windows alone. The binding ends when the job's completion entry is written, so a request of an aborted or failed job after its completion entry fails the check, because it either fits no job in flight or binds the slot to a job whose windows do not hold it. Such a request is reported with the number of the completed job whose windows hold it. A request that fits windows of two jobs, a job bound to two slots and a host request with a nonzero slot are errors too. Cases place the jobs of one case apart by at least 4 KiB, so the first request of a slot names exactly one job.

The completion entry of an aborted job also makes its slot quiet, and so does that of a job that received an SLVERR or DECERR response on an R beat or B carrying its slot, because a bus error ends a job as an abort does. From then on every AR or AW whose ID carries that slot is an error (VIOL_ABORTED_SLOT), whatever its address, until a request of the slot fits the windows of another job in flight and none of the aborted job's windows. That request is the first of a new job in the slot, and the rule ends there. Host requests are not checked by this rule, because they always carry slot 0. The monitor counts the ARs under each job's slot up to its completion entry, and the ``quiet`` step fails a case in which the aborted job issued none, so the rule cannot pass a case that never exercised it.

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
* A descriptor read or completion entry lies at another address than the rings as laid out give, or PERF_RECORDS differs from the index-list bytes strobed at the port divided by 4, in the cases that check them.
* A measurement is missing or misses its target.

Aborted jobs must complete with ABORTED, count 0 and checksum 0, unless their completion was written before the ABORT write. The detail field of ABORTED is not checked, because the specification does not define it. A bus error must give BUS_ERROR with the unit and AXI response in the detail field, and a window fault must give WINDOW_FAULT with the unit in detail bits 5:2, count 0 and checksum 0. Detail bits that the specification does not assign to a status are expected to be zero, as the model gives them. A ``measure_bus_error`` step prints three figures of one job: the cycles from its first error response at the port to its completion entry (``NAME_cycles``, which has a target), the requests of its slot issued after that response (``NAME_requests``) and the cycles from the response to the last of them (``NAME_last_request``). A job whose region 0 the memory altered between run generation and the first merge pass is predicted by merging the altered runs group by group, each merge keeping the order of its inputs and taking the lower run on equal keys. The detail bits follow from that output: bit 0 when a key is smaller than the one before it, bit 1 when the number of indexes differs from count, and bit 2 when the index checksum differs from that of 0 to count - 1. The completion, the index list and region 0 must match the prediction, and every patch must have been applied.

Top-level cases
---------------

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
     - A doorbell and a CTRL write that disables both descriptor rings, presented 0 to 24 cycles apart in either order. The host presents the second write before the first is answered, and records the clock edge of each write response. Each of 18 points publishes one small job on the high or the normal ring, waits until STATUS bits 9 and 10 are clear, and reads HEAD then and 64 cycles later. With the CTRL response before the doorbell response, the descriptor must not be read. With the CTRL response after it, the specification gives no read latency, so the read may or may not happen, but a read must be accepted. HEAD must move by at most one entry and by as many entries as the port monitor saw descriptor reads, and neither may change once the two bits are clear. The sweep must hold points of both outcomes. The rings are then enabled again, and every job must complete once and be exact. The register port answers two writes at least two cycles apart, so the two responses never land on neighbouring edges.
   * - ``random_amber``, ``random_basalt``, ``random_cobalt``
     - Random multi-job cases at the small configuration, described below.
   * - ``fetch_error_beside_three_pass``
     - A fixed random batch at the small configuration with its own memory settings: GLOBAL 0x400 (run cap 16, output check off), a DECERR on a run generation write, an SLVERR on a region 0 read by fetch, and two exact jobs, one of them in three passes.
   * - ``bus_error_bound_rungen_write``
     - One job of 8,192 records with one 8-byte key field and a stride of 8 bytes in runs of 1,024, so one merge pass, and a job of 1,500 records behind it. The memory answers every request after 20 cycles, in order and with no stalls. The third run generation write burst of the first job gets SLVERR. That job must end with BUS_ERROR from run generation, its completion entry must be written within 4,096 cycles of the error response, and no request of its slot may follow the entry. The second job must be exact.
   * - ``bus_error_bound_fetch_read``
     - As ``bus_error_bound_rungen_write``, with read data returned in 30 % of the cycles and SLVERR on the first beat of the third fetch read burst of the first job, which must end with BUS_ERROR from fetch.
   * - ``bus_error_bound_fetch_read_queued``
     - The memory of ``bus_error_bound_fetch_read``. A one-pass job of 12,288 records in 24 runs of 512 (8,192 in 8 runs of 1,024 at the small build), whose runs hold nearly disjoint key ranges, and a job of 256 records in runs of 16 behind it, whose group therefore waits in ``rh_fetch`` behind the first job's group. The first beat of the second job's third fetch read burst gets SLVERR. At that burst the first job must be in flight and must have written at most 8 index-list bursts (12 at the small build). The second job must end with BUS_ERROR from fetch within 4,096 cycles of the error response, no request of its slot may follow its completion entry, and the first job must be exact.
   * - ``bus_error_bound_writer_scratch``
     - As ``bus_error_bound_fetch_read`` with 8,448 records in runs of 256 (1,024 at the small build), so two passes whose first group merges 8,192 records into region 1. The third scratch write burst of the writer gets SLVERR, and the job must end with BUS_ERROR from the writer.
   * - ``bus_error_bound_writer_index``
     - As ``bus_error_bound_fetch_read``, with SLVERR on the third index-list write burst of the first job, which must end with BUS_ERROR from the writer.
   * - ``abort_at_error_rungen_write``
     - The memory answers every burst after 20 cycles, in order and without stalls. Four jobs of 4,096 records in runs of 512 run one after another, each beside a job of 700 records. The B response of each job's third run-generation write burst is SLVERR and gated (see Gated errors), and the job is aborted so that the response reaches the port 3 cycles after the ABORT is matched, in the cycle of the match, 3 cycles before it and 24 cycles before it. A job whose ABORT is matched before the response must end ABORTED. An ABORT matched in the response's cycle or up to 15 cycles after it may give ABORTED or BUS_ERROR from run generation, and one matched 16 cycles or more after it must give BUS_ERROR, because the interface has the block take an error a few cycles after its response and gives no figure. The completion must be written within 4,096 cycles of the ABORT write for ABORTED and of the error response for BUS_ERROR. IRQ_STATUS bit 2 must be clear after an ABORTED job and set when the completion reached the port before the match. No request of the job's slot may follow its completion entry, every burst must be answered at idle (``drained``), and the other jobs must be exact. It runs in the list ``top`` at the small build and in ``regress`` at the default build, as do ``abort_at_error_fetch_read``, ``bus_error_pair_one_job`` and ``bus_error_pair_fetch_two_jobs``, which take 77 to 180 s of one core at the default build.
   * - ``abort_at_error_fetch_read``
     - As ``abort_at_error_rungen_write``, with DECERR on the first beat of each job's third fetch read burst and a 6-byte key of two fields. The allowed status near the response is ABORTED or BUS_ERROR from fetch.
   * - ``bus_error_pair_one_job``
     - The memory of ``abort_at_error_rungen_write``. A job of 4,096 records in runs of 512 gets DECERR on the first beat of its 40th fetch read burst and SLVERR on the B response of its first index-list burst, both gated and presented one cycle apart, the fetch error first. It must end with BUS_ERROR from fetch or from the writer, with that unit's response. A second such job gets both responses in the same cycle, and it too may end with either unit, because an error is taken one to three cycles after its response. A third gets the writer's response four cycles before the fetch response and must end with BUS_ERROR from the writer (detail 0x12), whose error is taken first. Each runs beside a job of 700 records, which must be exact. Each must complete within 4,096 cycles of its first error response, no request of its slot may follow the completion entry and every burst must be answered at idle.
   * - ``bus_error_pair_fetch_two_jobs``
     - The memory of ``abort_at_error_rungen_write`` and the first two jobs of ``bus_error_bound_fetch_read_queued``, followed by a job of 700 records. The second job's third fetch read burst gets DECERR on its first beat. Once it has been requested and the first job is in flight, the first job's second fetch read burst from then on gets SLVERR on its first beat. Both are gated and presented one cycle apart, the first job's first, so the group at the head of the group table of ``rh_fetch`` and the group queued behind it fail in consecutive cycles. Both jobs must end with BUS_ERROR from fetch with their own responses within 4,096 cycles of their error responses, no request of either slot may follow its completion entry, every burst must be answered at idle, and the third job must be exact.
   * - ``bus_error_pair_writer_two_jobs``
     - The memory of ``abort_at_error_rungen_write``. A job of 4,096 records in runs of 512, a job of 256 records in runs of 16 behind it and a job of 700 records. The B responses of the first index-list burst that starts in the last KiB of the first job's list (SLVERR) and of the second job's first index-list burst (DECERR) are gated and presented one cycle apart, the first job's first. Both jobs must end with BUS_ERROR from the writer with their own responses, and the checks of ``bus_error_pair_fetch_two_jobs`` apply. The wait for both bursts is limited to 30,000 cycles.
   * - ``bus_error_header_read_slow``
     - The memory answers reads after 200 cycles and writes after 20. A job of 12,288 records with one 8-byte field in 16-byte headers runs alone until run generation has written its first beat. The next header read burst then gets SLVERR on its first beat, and a job of 700 records is published. The error response must reach the port after some of the first job's run bytes and before the first 64 KiB of them, that is, while run generation drains its first half. The job must end with BUS_ERROR from the extract unit within 4,096 cycles of the response, no request of its slot may follow the completion entry, every burst must be answered at idle, and the second job must be exact. The requests of the slot between the error response and the completion are printed.
   * - ``tied_write_backpressure``
     - A job of 3,000 records with 24-byte keys whose 8-byte prefix is the same for every record, in runs of 128, and a job of 1,200 records with 16-byte keys of the same kind, in runs of 64. The memory holds AWREADY and WREADY low in 70 % of the cycles, withholds write responses in 60 % and stalls AR and R in 10 %.
   * - ``suffix_port_progress``
     - Default configuration only. One job of 8,192 records in 32 runs of 256 48-byte records, whose 40-byte keys tie through word 3 in groups of 128 and differ in word 4. Every run holds four records of each group, so group j lies at positions 4j to 4j + 3 of every run, and every run starts at the start of its 4 KiB stream buffer. By the bank map the four records fill entries 3j to 3j + 2 of all eight banks of a leaf, and every key word that the engines read of a record lies in one of the three bank pairs from which ``rh_write`` reads that record's granules. Whenever the engines read one group of a leaf while ``rh_write`` reads another group of the same leaf, their reads therefore fall on the same pairs at other entries. AWREADY and WREADY are low in 70 % of the cycles at random until the index list's second write burst, then for 1,400 of every 2,000 cycles in three periods, and then released. Reads are not stalled. The release must come before the index list's 25th write burst, the output and the runs must be exact, no assertion may fire, and the case must end within its watchdog of 250,000 cycles. Generation fails unless the model's runs hold every group at its positions with the first four key words equal.
   * - ``abort_tied_long_keys_mid_pass``
     - Three jobs in flight under write backpressure: AWREADY and WREADY low in 70 % of the cycles, write responses withheld in 60 % and AR and R stalled in 10 %. The first job holds 4,096 records in runs of 256 (512 at the small build) whose 40-byte keys (24-byte at the small build) share one 8-byte prefix and tie in four classes through the second key word. Behind it come a two-pass job of 2,200 records (1,500) with 24-byte keys (16-byte) whose prefixes tie in three classes, and a job of 2,000 records (1,500) with random 8-byte keys. At the first job's third index-list burst the write channel is held for 600 cycles and then runs again for 150 cycles, and the first job is aborted. All three jobs must be in flight at the ABORT write, and the first must have written at most 12 index-list bursts. The abort must complete within 4,096 cycles, no request of the aborted job may follow its completion entry, and the other two jobs must be exact.
   * - ``ties_last_byte_latency_steps``
     - A job of 4,096 records in runs of 128 (2,048 in runs of 256) with 40-byte keys (24-byte) in three prefix classes, and a job of 2,000 records in runs of 64 (1,000 in runs of 128) with 36-byte keys (20-byte) in two. Within a class the keys are equal in every byte but the last, so every tied request compares every key word of every item, and the last word of the second job is half masked. The later key words are a hash of the prefix, so the classes differ in every word. The read latency is 1 to 4 cycles until the first scratch read of each job and then changes twice during each job's pass, through 200 to 260, 1 to 300, 1 to 4 and 120 to 200 cycles.
   * - ``ring_size_registers``
     - HRING_SIZE, NRING_SIZE and CRING_SIZE are written 36, 1,000, 0x10004 and 0xFFFFFFFF in turn, with every ring disabled and HEAD and TAIL at 0, and must read back the value written. Each value lies outside 1 to 16 and acts as 1, so every ring has two entries. For each value three descriptors are published on each descriptor ring, one at a time after the previous completion, at entries 0, 1 and 0, and the six completions must be written at entries 0, 1, 0, 1, 0 and 1 of the completion ring. The port monitor prints every descriptor read and completion entry, and the checker compares their addresses in ring order with those of the rings as laid out, so the third descriptor of a ring must be read at ring base + 0x000. From its third entry up to 32 KiB past its base, each descriptor ring area holds descriptors of field count 0, so a read there ends in a refused job. HEAD of both rings must read 1 and CRING_TAIL 0 under the ring mask, and PERF_JOBS 24.
   * - ``perf_records_abort``
     - The memory answers every read and write after 20 cycles, in order and without stalls. A one-pass job of 4,096 records with one 8-byte field is aborted once four of its index-list W beats have been paired with their AW at the port, and a job of 1,000 records then runs alone. At idle after each job, PERF_RECORDS must equal the index-list bytes strobed at the port since reset divided by 4, because the register counts the index entries written by the final passes of every job. The aborted job must have strobed part of its list and its abort must complete within 4,096 cycles, and the second job must be exact with all 4,000 of its index bytes strobed.
   * - ``gather_index_window_fault``
     - A gather job of 100 traces of 1,021 bytes beside a job of 2,500 records (5,000 at the default build) in runs of 64. When gather first reads the index-list beat of positions 60 and 61, the memory changes those two words to 100 and 102, so gather asks for traces that lie past its trace window and outside every window. The request must be refused inside the block, so the port monitor sees nothing outside the job's windows, and the job must end with WINDOW_FAULT and detail 0x14 (gather). Its index list must be the model's with the two changed words, and its runs in scratch must match the model. The other job must still be in flight at that completion and must be exact.
   * - ``abort_tied_queued_behind_tied_pass``
     - A one-pass job of 2,048 records in 32 runs of 64 (8 runs of 256 at the small build) with 40-byte keys (24-byte) that are equal in every word but the last, whose values lie in a separate range for each run. The order therefore passes through the leaves one after another, and every tied request compares every key word. Behind it comes a job of 512 records in 32 runs of 16 (256 in 8 runs of 32) with 24-byte keys (16-byte) that share one prefix. Once the first job has written its first index-list burst and the second has made four scratch reads, the second job is aborted. The first job must then be in flight with at most 6 index-list bursts written. The abort must complete within 4,096 cycles, the first job must be exact, and no request of the aborted job may follow its completion entry.
   * - ``abort_queued_behind_front``
     - The memory answers reads and writes after 2 to 70 cycles, reorders across IDs and does not stall. A job of 12,000 records with a 6-byte key in 24-byte headers, a job of 1,250 records with a 20-byte key and a job of 300 records are published together on the normal ring. Once HEAD has passed all three, and 600 cycles after the first job's first header read, the second job is aborted. At the ABORT the first job must be in flight with no scratch read made, and the second job must have made no header read, so it still waits for header extraction. The abort must complete within 4,096 cycles, and the first and third jobs must be exact.
   * - ``abort_third_queued_behind_front``
     - As ``abort_queued_behind_front`` with a first job of 8,000 records in 16-byte headers. The third job is aborted 400 cycles after the first job's first header read, while neither the second nor the third job has made a header read. The first and second jobs must be exact.
   * - ``abort_queued_slot_reuse``
     - The memory of ``abort_queued_behind_front``. A job of 10,000 records in 20-byte headers, a job of 1,250 records and a job of 300 records are published together, and the second job is aborted 300 cycles after the first job's first header read, before it has made a header read. At its completion the first and third jobs must still be in flight, and the first job must have made at most 150 of its 196 header bursts, so that the next job arrives while the first one still extracts. A fourth job of 1,500 records is then published and must take slot 1, the slot of the aborted job, which the SLOT step checks at its first header read, as it checks slot 0 for the first job and slot 2 for the third. The abort must complete within 4,096 cycles, and the other three jobs must be exact.
   * - ``abort_queued_behind_front_end``
     - The memory of ``abort_queued_behind_front``. Three rounds of two jobs. In each round a job of 2,000 records (1,800 in the third round) runs ahead, and the job behind it is aborted 0, 40 and 250 cycles after the first job has made the number of 1 KiB header bursts that covers its header window (32, 32 and 43). At the ABORT the first job must have made no scratch read, and at its completion it must have made no more header bursts than that number, so the ABORT comes after the first job's last header request and before its merge pass. The aborted job of the second round gathers. Each abort must complete within 4,096 cycles, and the first jobs must be exact.
   * - ``abort_queued_behind_front_end_short_records``
     - As the first round of ``abort_queued_behind_front_end``, with a first job of 12,000 records whose 1-byte headers each hold a 1-byte key, the smallest stride and key that the interface allows. A job of 300 records is queued behind the aborted one. The ABORT follows the first job's 12th header burst of 1 KiB, which covers its window of 12,000 bytes, so the header data that the first job has requested and not yet turned into keys can hold several thousand records. At the end the first job must have made no more than 12 header bursts. The abort must complete within 4,096 cycles, and the first and third jobs must be exact.
   * - ``abort_merge_queued_behind_final_pass``
     - The memory of ``abort_queued_behind_front``. A one-pass job of 8,192 random 8-byte keys in 32 runs of 256 (8 runs of 1,024 at the small build), so that no leaf is free before the end of its pass, and a job of 256 records in 8 runs of 32 behind it. From the first job's first scratch read on, the memory withholds read data in 65 % of the cycles. The second job is aborted 400 cycles after it has written its runs (8 scratch write bursts), and at the ABORT it must have made no scratch read, while the first job must be in flight with at most 8 index-list bursts written. The abort must complete within 4,096 cycles, and the first job must be exact.

Long cases
~~~~~~~~~~

The list ``regress`` holds cases that take more than about 30 s of one core at the default build, which the CI budget cannot take. ``make test-top-regress`` runs it outside CI on the build of ``make tb-build-default``, and ``make regress`` includes it. A case can name its lists per build, and ``tied_groups_same_positions``, ``abort_queued_behind_long_front`` and the five cases of aborts with held read data run in ``top`` at the small build and in ``regress`` at the default.

.. list-table::
   :header-rows: 1

   * - Case
     - Checks
   * - ``abort_queued_behind_long_pass``
     - As ``abort_queued_behind_pass``, with the memory settings of the test list, a first job of 65,536 records in 32 runs of 2,048 and a second job of 1,024 records in 32 runs of 32. The abort must come before the first job has written 64 of its 256 index-list bursts.
   * - ``abort_queued_behind_long_front``
     - As ``abort_queued_behind_front``, with a first job of 15,885 records whose key is the longest of the build (40 bytes, 24 at the small build) in 48-byte headers, a gather job of 1,250 traces of 300 bytes as the aborted job, a third job of 400 records in runs of 16, and the ABORT 1,500 cycles after the first job's first header read.
   * - ``three_pass_short_runs``
     - One job of 16,385 records in runs of 16 (run_log2 = 4), so that its 1,025 runs take three merge passes at FAN_IN 32. The completion, the index list and both scratch regions must match the model, and the model's order must match lexsort.
   * - ``tied_groups_same_positions``
     - Two one-pass jobs of 8,192 records in 32 runs of 256 with 40-byte keys (1,024 records in 8 runs of 128 with 24-byte keys at the small build). As in ``suffix_port_progress``, every run starts at the start of its stream buffer and holds group j at the same positions, one record per run in the first job and eight in the second. A group ties in every key byte but the last, and the later key words are a hash of the group, so neighbouring records of a run differ in every word and a word read for the wrong item changes the order. Every leaf then holds the records of one group at the same buffer positions, and the nodes of one level ask for the same word addresses on different leaves. AWREADY and WREADY are low in 70 % of the cycles until the second job's first index-list burst, then for three periods of 1,400 cycles with 600 free cycles between. The output must be exact within a watchdog of 250,000 cycles, and generation fails unless the model's runs hold every group at its positions. The index-list rate of each job is printed.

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

Aborts with the read address channel held
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A read request that ``rh_fetch`` has taken before the kill of its job can still wait inside the block, and ARREADY low makes it wait longer. These cases check that no such request reaches the AR channel after the aborted job's completion entry. The first job is that of the cases with held read data. The second job holds 1,024 records in 32 runs of 32 with one 8-byte field, so it merges in one pass at the default build and in two at the small build, and the third holds 700 records in runs of 32 with one 4-byte field of 30 values. All three are submitted together. The fetch reads of slot 1 are held for 1,500 cycles, so the aborted job's merge bursts stay out past the ABORT. At the second job's fourth scratch read, with the first and third jobs in flight and both first slots checked by the SLOT step, the ``hold_ar`` step is followed at once by the ABORT write. The write is presented at the clock edge at which ARREADY goes low, so ARREADY is low before the register port accepts it. The abort must complete within 4,096 cycles, the other two jobs must be exact, the quiet rule of the port monitor applies to slot 1, and the ``quiet`` step requires at least one AR of the aborted job before its completion entry. The cases run in ``top`` at the small build and in ``regress`` at the default build.

.. list-table::
   :header-rows: 1

   * - Case
     - ARREADY held low
   * - ``abort_mid_pass_ar_stall_16``
     - 16 cycles
   * - ``abort_mid_pass_ar_stall_64``
     - 64 cycles

``abort_beside_held_read`` puts the ARREADY hold beside a held read of another job. The memory holds the fetch reads of slot 0 for 20,000 cycles from the start of the case until the first scratch read of a job of 256 records in runs of 32, so that read stays out while a job of 2,048 records in runs of 256 in slot 1 fills its stream buffers behind it in ``rh_fetch``. At the second job's fourth scratch read ARREADY is held low for 64 cycles and the second job is aborted, so its fetch requests are still in the read multiplexer at the abort. The abort must complete within 4,096 cycles, the quiet rule of the port monitor applies to slot 1, the first job must be exact, and STATUS must read idle within 40,000 cycles of the second completion. The aborted job's windows stay open until its completion, so its waiting requests are sent and none is refused, and the ``QUIET`` line counts the reads of slot 1 sent after the ABORT. The case runs in ``top`` at the small build and in ``regress`` at the default build.

Aborts in mid-group
~~~~~~~~~~~~~~~~~~~

These cases abort a job during its final pass, while the root emits its records, with the merge group of a second job of another key length queued behind it, so the tree passes from the killed group to the next one. Both jobs are submitted together, so the first takes slot 0 and the second slot 1, which the SLOT step checks. The ABORT is written at a given index-list AW of the first job, in some cases a few cycles later. The abort must complete within 4,096 cycles, no request of the aborted job may follow its completion entry, the ``quiet`` step applies, and the second job must be exact, so no record of the first job may reach its index list or its runs. The cases run in ``top`` at both builds.

A case counts only when the abort lands in the middle of the first job's output, which the ``abort_in_output`` step checks after the completions. The port monitor takes the cycle of an index-list beat from its W handshake, which can come before the AW, and credits the beat to its job when the AW arrives. The step fails the case unless every condition below holds at the cycle of the ABORT write response.

* Index bytes of the first job have been written, the last of them at most ``max_gap`` cycles earlier.
* At least ``min_left`` bytes of its index list are still to come.
* The second job has written every byte of its runs (count x record size) and no byte of its index list.
* The second job has made at least ``next_reads`` scratch reads, where the case gives that number.

The gap allows for the writer's bursts. 256 cycles is about four 1 KiB index-list bursts at the rate of use case 1, and 1,024 cycles is four at one record per cycle, the rate of use case 2. The testbench prints a ``MIDOUT`` line with the ABORT cycle, the first job's first index beat and its last before the ABORT, its bytes written and its list size, and the second job's run bytes and scratch reads at the ABORT. The ``handover`` step prints a ``HANDOVER`` line with the first job's last index beat, its index bytes after the ABORT and its completion, and the second job's first index beat, and fails the case when that beat came before the ABORT. ``rh_check.py`` prints both lines as notes and fails a case that lacks one of them. Figures in parentheses are those of the small build.

.. list-table::
   :header-rows: 1

   * - Case
     - First job, aborted
     - Second job
     - ABORT
     - Bounds
   * - ``abort_mid_group_handover``
     - 4,096 records (1,024) with 8-byte keys in 32 runs of 128 (8 runs). The 2 KiB runs leave room in every stream buffer for the second job's first burst, so that burst can be read while the first job is still merging.
     - 512 records (256) with 24-byte keys (20-byte) in 16 runs of 32 (8 runs)
     - at the sixth index-list AW (third)
     - gap 256 cycles, 4,096 bytes (1,024) to come, 16 scratch reads (8), one per run of the second job
   * - ``abort_mid_group_leaves_done``
     - 8,192 records (4,096) in 32 runs of 256 (8 runs of 512) whose keys lie in nearly disjoint ranges by run, so the leaves finish one after another and the second job's reads start at the finished leaves
     - 512 records with 24-byte keys (20-byte) in 16 runs of 32 (8 runs of 64)
     - at the eighth index-list AW (fourth)
     - gap 256 cycles, 16,384 bytes (8,192) to come, one scratch read
   * - ``abort_mid_group_late``
     - 8,192 records (4,096) with a 6-byte key of a big-endian two's-complement field and a little-endian unsigned field, in 32 runs of 256 (8 runs of 512)
     - 1,024 records (512) with 20-byte keys whose first 8 bytes take 16 values, in runs of 32 (64)
     - 9 cycles after the 24th index-list AW (12th)
     - gap 256 cycles, 2,048 bytes (1,024) to come
   * - ``abort_mid_group_tied``
     - 4,096 records with 24-byte keys whose first 8 bytes are equal for every record, in 32 runs of 128 (8 runs of 512), so every comparison goes to the tiebreak engines
     - 1,024 records with one 4-byte little-endian field, in 16 runs of 64 (8 runs of 128)
     - 37 cycles after the sixth index-list AW
     - gap 1,024 cycles, 8,192 bytes to come

Random cases
~~~~~~~~~~~~

A case with a ``random`` entry is drawn from its name and build by ``rh_case_gen.py``. It runs two or three batches of two to four jobs through both rings. Each job has a random schema of one to eight fields whose sizes add up to a key length drawn from 1 to MAX_KEY, with every size, type, byte order and direction and random offsets that may overlap. Field values are random, heavily tied, constant, equal but for the low byte, in sequence, or special integers and floats. Counts range from 0 through small counts that are not multiples of LANES up to a few thousand, trace lengths from 240 to 65,536 including odd ones, and run_log2 is 0 or 4 to 12. About a third of the jobs gather, when their traces take at most 300,000 bytes. Between batches the case may write GLOBAL with a new run cap, and sometimes with the output check disabled. It first reads HEAD of both rings until HEAD equals TAIL, so the earlier jobs keep the value they took. Read data of different IDs is always interleaved beat by beat, and the memory latency, the stall rate of each channel and reordering are drawn once per case.

About a fifth of the jobs get one SLVERR or DECERR on a beat they must access (a header beat holding key bytes, an index-list write, a region 0 read or write, a trace read or a trace-output write) and must end with BUS_ERROR and the unit and response that the beat implies. About a quarter are aborted once they have made a drawn number of accesses to their scratch, header or trace-output window. Such a job must end with ABORTED within 4,096 cycles of the ABORT write, or exactly as the model predicts when its completion entry was written before the ABORT write ended. Every other job must match the model and lexsort, and every request is checked by the monitor.

``random_tied_pumice``, ``random_tied_rowan`` and ``random_tied_sienna`` run at the default configuration only and weight the draw towards the tie path. Their keys are 24 to 40 bytes long, with the fields placed back to back, and the first 8 key bytes of a job tie in groups of about 2, 4, 8 or 32 records, while the later fields are drawn as above. About 70 % of their jobs gather when the traces take at most 1,000,000 bytes. Most of their aborts come at a drawn index-list write, a quarter to three quarters of the way through the final pass, because only the final pass writes the index list.

``random_amber``, ``random_basalt`` and ``random_cobalt`` run in ``make test-top`` at the small configuration. ``make test-random`` runs every case of the list ``random`` at the small and default configurations (``RANDOM_CFGS``) on the builds of ``make tb-build-small`` and ``make tb-build-default``. At the small build the list holds the 13 seeds from ``random_amber`` to ``random_meadow``, and at the default build the ten seeds from ``random_dune`` to ``random_meadow`` and the three tied seeds. ``random_lagoon`` at the small build kills a job while the drain leaves of run generation move to the next job's half, which ``rungen_kill_leaf_move`` of ``make test-rungen`` also covers at the unit.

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

The range builds split the model into functions of at most 400 statements, group them into 64 files (``RANGE_GROUPS``) and compile those at ``-O0`` with two jobs (``RANGE_BUILD_JOBS``) after Verilator has exited. Verilator otherwise puts the model into as many files as it has build jobs, and at 64/8/40 a single file does not compile in the memory of a shared machine. ``test-range`` is not part of CI, because of its build time.

Use-case rates over seeds
~~~~~~~~~~~~~~~~~~~~~~~~~

The rates of use cases 1 and 2 depend on the generated keys, which ``make measure`` draws once per case from its name. ``make measure-seeds`` runs ``uc1_survey_resort_rate``, ``uc2_long_keys_rate`` and ``uc2_second_suffix_word_rate`` on the default build once for each seed named in the case (``alder``, ``birch``, ``cedar``, ``hazel`` and ``willow``), as the list ``seeds``. A run named CASE@SEED draws its data from the case name and the seed name, and the simulator seed is derived from the seed name. The memory answers every read after exactly 200 cycles, as in ``make measure``, so the simulator seed changes only the random initial state. Every run is checked as in ``make measure`` and fails when its figure is below the target (3.6 records per cycle for use case 1, 1.0 for use case 2). ``rh_run.py`` then prints each figure for every seed, with the lowest and its target, and fails when a figure is missing. The target is part of ``make regress`` and not of CI because of its run time.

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
     - register map, rings and completions against a model, SIZE written 36, 1,000, 0x10004 and 0xFFFFFFFF on each ring and read back, with descriptors read at entries 0, 1 and 0 and completions written there of the two-entry ring each value gives, four clients against a memory with reordering, window edges, a rejected burst followed by another client's burst, the per-slot flag of read requests taken and not yet sent or answered against a count at the ports, every local answer against the bursts of its client and slot at the memory, and at least one read and one write answer given while a burst of another slot of the client was there, reset in traffic, idle outputs low while any taken request is unanswered, one client and then four streaming with no backpressure at the port (one AR, AW and W per cycle, one request taken per cycle at a single client, and the first AR five cycles after its request was taken), at LANES 2, 4 and 8
   * - ``test-jobseq``
     - ``rh_jobseq``
     - every validation status, window rounding for counts 1 to 17 with unaligned bases, group commands against a model, four jobs in flight, abort in every phase and the abort sweep around a completion, error kills, the completion of a killed slot held while the read multiplexer still has a request of it
   * - ``test-extract``
     - ``rh_extract``
     - every field type, size, byte order and direction, float specials, strides 1 to 65,536, only covering beats read, bus errors with the report 3 to 3 + slots cycles after the error beat, kills including a sweep around the report cycle, the quiet of every kill against its bound (Rhine-MSE architecture, Extraction, Kills) and never before the second cycle after the slot's last read beat; a short job queued behind a job of 16,000 one-byte keys and killed once all its reads are answered, with the sink ready in every cycle and at about one record per cycle, and the quiet required in the next cycle (``kill_queued``, ``kill_queued_slow``), or once some are answered (``kill_queued_reading``), with the job ahead and the next job in the killed slot exact; kills of a queued job with its reads answered from three cycles before its activation to three after, with the quiet required in the next cycle and no key of the job after the kill (``kill_at_activation``); kills from four cycles before a short job's last emit to two after, with the next job in the slot at once and at least one quiet finding entries of the slot in the output queue (``kill_last_groups``); a kill with as many one-beat bursts in flight as the read data buffer has beats, held 400 cycles by the memory and the last answered with SLVERR, with the quiet required two cycles after the last beat, no report and the next job in the slot exact (``kill_full_bursts``); reset in traffic, nine builds
   * - ``test-rungen``
     - ``rh_rungen``
     - all record sizes, counts around every run boundary, duplicates, backpressure, bus errors reported 2 to 5 cycles after the response and followed by a kill as ``rh_jobseq`` sends it, no new request of a failed slot and its written records checked, DECERR on four bursts with slow responses and the kill 200 cycles after the report, with the next job of another slot exact (``rungen_error_early_report``), SLVERR on a job's last burst (``rungen_error_last_burst``), kills while the SLVERR burst is in flight and zero to two cycles after its response, with no report and the next job of the slot exact (``rungen_error_near_kill``), kills including a sweep up to the report cycle, no report or new request in a kill cycle, kills in the quiet cycle and one cycle either side, kills at every beat of a group and around the start of a drain with another job behind, a kill while both key input registers hold beats of the run and the second is its last, with the next job of the slot behind (``rungen_kill_queued_last_beats``), a kill in the cycle after a refused write request that is then held off for eight cycles, with the quiet checked to follow every response (``rungen_kill_refused_request``), a kill while leaves still read the job's run and another job's run is already their target, whose first write burst gets SLVERR and whose bus error must be reported and its kill drained (``rungen_kill_leaf_move``), 16-record runs across a change of record size, a short last run with slow input, steady-state and end-to-end rates of eight runs of each record size and of 16- and 32-record runs, and in the eight runs of each record size no cycle in which the cut holds no sorted group while a key beat waits (``rungen_cut_gapless``), and kills of a job queued behind a longer job, each with its quiet checked against its bound and the older and later jobs checked exact: its command queued behind the older job's command (``rungen_kill_queued_command``), its command waiting at the port with the next job of the slot killed as well (``rungen_kill_waiting_command``), its key beats queued behind the older job's last beat (``rungen_kill_queued_beats``), its run draining behind the older run with the half refilled at once (``rungen_kill_dead_half``), its run next at the root when the older run's end marker leaves in the cycle after the kill (``rungen_kill_root_next``, ``rungen_kill_root_move``), and its data behind other slots' bursts in the run writer, with and without a burst presented before the kill, against a model of the write multiplexer's client buffer and slot hold (``rungen_kill_writer_queued``, ``rungen_kill_writer_presented``)
   * - ``test-fetch``
     - ``rh_fetch``
     - leaf streams against a model with reordered reads, prefetch across groups, one run holding the smallest 48-byte records at 32/4 and 64/8, and in the same two cases a record queue filled to its bound (described below), a read error in the head group and one in the group behind it while the head still has beats to come, each reported at most two cycles after its beat and never followed by an OK report (``fetch_f8_l4_bus_error``), SLVERR on every late beat of a killed group with no report, kill, scheduler choices against a model; engine word and write granule reads against a port model of the request buffers, bank map and grant order, with every grant, credit, tag and latency and every word and granule of a live record checked, bank conflicts on one leaf, a kill with reads of the killed run buffered and at least one of them presented or in flight; a kill whose bursts the memory holds for 20,000 cycles, quiet within four cycles of the kill and before the group ahead reports, with the killed slot reused in the same leaves behind the held bursts and its records checked (``fetch_f8_l4_kill_held``, ``fetch_f16_l2_kill_held``); reads written while the ports are idle so that two ports of one class share a word, two classes meet on one bank at two rows, a class is granted past a refused lower one, and a refused read is granted when presented again in the next cycle, each counted and required (``grant_cases``); write reads at full rate with no refusal at LANES 2 and 4 (``granule_map``); all 32 engine ports on the banks of the write reads at other rows, every write read granted when presented and every engine read answered once the write reads stop (``port_priority``); the register files on their models with the read data lost in every cycle without a read, at LANES 2 and 4 (``macro_read``)
   * - ``test-write``
     - ``rh_write``, ``rh_check``
     - output byte-exact with strobes and burst rules; the granule ports served from a model of the stream buffers with the order, credit and latency of ``rh_fetch_granule_port`` (at LANES 8 a two-entry buffer per port, 40 % of grants refused at random up to the port's wait bound, credits down to 0), every read checked against its credit and the live records of its leaf; frees in run order and only once every granule of the record has been answered; kills at eight points of a group with exactly one quiet each and no write outstanding at quiet; kills in a cycle in which the group presents granule reads, with every port holding its grants for 16 cycles at LANES 8, and quiet only after every read of the slot is answered; at LANES 8 late granules, one port and later every port holding its grants for 16 and 12 cycles while a group of 48-byte records is read; the read rate of each record size in both passes over a group of full blocks, which must reach the table value of the architecture manual (Granule reads) less 5 % at LANES 4; write errors at the head of the group queue and behind a group whose responses are held, some with the address channel held so that bursts of the group are queued, each reported once in the cycle after its response with no request of the slot first presented after that cycle, and an error report meeting a waiting head report, which must follow in the next cycle; PERF_RECORDS equal to the index entries strobed in W beats, also for final groups killed after a write error or after four W beats behind a held address channel; check details for corrupted streams
   * - ``test-mtree``
     - ``rh_mtree``, ``rh_tiebreak``
     - a node and 8-way trees at LANES 2, 4 and 8 against a stable merge model, with a behavioral engine of random latency (2 to 12 and 2 to 60 cycles) and with ``rh_tiebreak`` behind a cycle model of the ``rh_fetch`` word ports (two root entries and three others per port with a registered credit, one read presented a cycle from a register, the leaf's grant seen a cycle later, a read presented again when its port has nothing else of its kind and never granted twice, the bank map of the architecture manual (Word banks and read ports), four leaf word outputs per leaf granted root first and then by port number, one read per bank and cycle with reads of one word sharing, words two cycles after the grant, and bank pairs held at any row by write reads at random, 8 % a cycle unless ``+refuse`` sets it); the directed case ``word_port`` at LANES 4 and 8: the root round trip on free banks, the root's reads ahead dropped when its end prefixes differ, slots of one context sharing a port only at LANES 8, and a kill while the root's reads are held in the request buffers, with quiet only after every one of them has returned; every reply checked against positions and settled counts computed from the full keys; requests checked for a cross prefix tie or a tied previous reply, no gap in their items and ended flags only at an input's last record; duplicates across a buffer wrap, the review cases S1, T2 and T3, back-to-back groups of different key lengths with the root stalled 70 % of the time, kills of tied groups at three points and at each cycle of a root round trip, a second kill one cycle before, in and after each unit's quiet cycle, at every kill no block of the killed slot at the root after the tree's quiet and the quiet within its bound (Rhine-MSE architecture, Quiet of the merge tree), while the next group's first block may leave before it, the kill of a group whose first block waits in the last leaf's queue behind blocks of an older group while the root is held, which must be reported before the root is let go (``kill_queued``); three kill cases of the quiet rule, each failing when its timing is not reached: slot 3 killed after a root step of its group and slots 0 and 1 killed one and two cycles later, with and without blocks of their own in the tree, both reported ahead of slot 3 (``kill_lower_slots``), the root queue full of the killed slot's blocks, the root not ready in the kill cycle and then taking a block in every cycle as ``rh_write`` does, with a second slot killed where its earliest report meets the first slot's, against both bounds (``kill_write_drop``), and a later group of the killed job in the root queue behind the end marker of another job's group with the root held until k + log2(2 x LANES) + 2, whose blocks must leave after that group and before the quiet (``kill_later_group``); root rates untied, tied with 24-byte and with 40-byte keys, each printed with the cycles that waiting root reads and reads of other nodes lose by cause (behind a granted read presented again, behind another read of the port, refused on a pair held by a write read, on a bank taken at another row or to another read of the class) and the cycles an engine read waits for credit; outside ``make test-mtree``, the 32-way tree at LANES 4 (``make test-mtree-wide``) and one run holding the smallest tied 48-byte keys at 64/8 against a modeled 4 KiB buffer (``buffer_bound``, ``make test-mtree-bound``)
   * - ``test-gather``
     - ``rh_gather``
     - trace lengths 240 to 65,536 at unaligned bases, reordered reads, errors, kills, reset, gather rate

The record queue fill runs after the small run in ``fetch_f32_l4_small_run`` and ``fetch_f64_l8_small_run``. The last leaf takes three groups of empty runs and is held, so that the first end marker stays on its output, the other two empty runs wait in its run ring and no row leaves its record queue. It then takes a run of 16-byte records as long as its stream buffer, and the case fails unless every beat of that run arrives while the leaf is held. The queue then holds one row per buffer row, its bound, and the overrun assertion of ``rh_fetch_leaf`` checks that no unread row is written.

``granule_port_l8`` (``tb_rh_fetch_granule_port``) drives one write granule port of LANES 8 alone. A model of the ordered two-entry buffer checks the presented read, the credit and the response of every cycle, while the testbench writes reads only against the credit, refuses presented reads at random (often several cycles in a row) and resets the port under traffic. The case fails unless buffered reads were refused twice in a row and reads were granted straight from the port.

``fetch_f8_l2_macro_read`` and ``fetch_f8_l4_macro_read`` build ``rh_fetch`` as synthesis does, with ``RH_ASAP7_MACROS``, the register-file models of ``syn/models`` and a model of the clock gate, and define ``RH_MACRO_READ_LOST``, which makes the models invert their read data in every cycle without a read. The platform's own model of the register files loads unknown data instead, and neither Liberty view promises to keep the word. A leaf block refused by the testbench's leaf nodes must therefore be read again from the record queue while it waits, or the block check against the model and the assertion that a refused block does not change fail. The word banks are read in the same build.

The tree testbench is built with ``-fno-expand --unroll-stmts 100``. Verilator writes the code of each merge node once per instance, so every loop that it unrolls and every wide operation that it spells out word by word is repeated in every node. Loops of more than 100 statements are therefore kept as loops and wide operations left to library calls, which keeps the 64/8 build of ``make test-mtree-bound`` and the 32/4 build of ``make test-mtree-wide`` within minutes. Both targets are part of ``make regress``.

``buffer_bound`` gives run 0 400 records and each other run 40, and it starts every run with an empty key list, so run 0 alone holds the smallest tied keys and the case has 2,920 records.

Failures that stay in the unit suite are listed in ``dv/unit/known_issues.txt``.

Measurements
------------

``make measure`` runs the list ``measure`` at the default configuration. The two rate cases whose figure has no target (``uc2_long_keys_40_rate`` and ``uc2_ties_of_four_rate``) are in the list ``regress`` instead, because together they take about 11 minutes of one core, which the CI budget cannot take. The list ``measure`` has a build of its own in ``build/tb-measure``, in which the per-cycle code is compiled with ``-O1`` (``MEASURE_OPT``). The compiler level changes only the speed of the simulation, never a cycle count. In the rate and changeover cases the memory answers every read after exactly 200 cycles and every write after 20 cycles, with no stalls and no reordering. The abort cases use the memory settings of the test list.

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

The probe ``rh_tb_timeline`` (``dv/tb/rh_tb_timeline.sv``) is bound to ``rh_top`` in every top-level build and needs no change to ``tb_top``. When a job's first index-list beat leaves ``rh_write`` after the final pass of another job, the probe prints a block of ``TIMELINE`` lines to the simulator log of the case (``sim.log`` in the case folder). Each line gives the cycle of one event and its distance in cycles from the previous job's last index-list beat at ``rh_write``, negative when the event came first. The events are the new job's first token at each unit and, for reference, the last read burst, the root end marker, the last AW and the last write response of the previous job. A read burst or an AW is counted once when the unit raises it and again when the multiplexer takes it, because a full client buffer of the multiplexer keeps it waiting at the port. The last line is the longest wait at any one leaf from the previous job's last burst there to the new job's first burst there.

Known issues
------------

``dv/tests/known_issues.txt`` lists failures that stay in the suite. Each line gives a case (or ``*``), a configuration (or ``*``), a pattern and the reason. A failing case is reported as KNOWN-FAIL, and does not fail the target, only when every one of its failure lines matches a pattern listed for it, so a new failure in the same case still fails.

Builds
------

The test builds are compiled with ``-O0`` (``TB_OPT``), because the generated model of the default configuration is about 80 MB of C++. ``TOP_JOBS`` (cases run at once) and ``TB_BUILD_JOBS`` (compile jobs per build) default to a quarter of the cores reported by ``nproc``, and at least one, because CI runs several targets at once. The measurement build splits the C++ into up to 24 groups, compiles them with 6 jobs and uses ``-O1``, because at ``-O2`` gcc does not finish the largest generated file in a usable time.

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

The cover task must reach a waiting leaf that has seen 3 issues to other leaves and, while steady, one that has waited 15 cycles, which shows that both bounds are exact. Decisions are at least ``SchedLatency`` + 1 cycles apart: 4 cycles at four leaves, 5 at FAN_IN 8 and 6 at FAN_IN 32. The cycle bound at four leaves is the four decisions at that spacing. The same count gives 40 cycles at FAN_IN 8 and 192 at FAN_IN 32, which are not proven, because ``make formal`` proves the four-leaf harness only.

Three faults, each planted in a copy of the files, show that the properties can fail. Each must fail the ``prove`` run and ``make formal-sva`` on the assertion given.

.. list-table::
   :header-rows: 1

   * - Fault
     - Assertion that fails
   * - Cool-down one cycle longer
     - Bound in cycles
   * - Cool-down one cycle shorter
     - Exact picks
   * - Rank without the round-robin offset, so the leaf issued last wins ties
     - Bounds in decisions and in cycles

A cool-down one cycle shorter keeps both bounds. The extra cycle only makes the picks exact, as the leaf needs that cycle to apply its issue.

The bounds apply to waiting leaves only. An eligible leaf that still holds records can be passed over for as long as other leaves report smaller keys, since the rule serves the earliest deadline first.

Proof runs
~~~~~~~~~~

``make formal`` runs the ten tasks below. Depths are those of the ``.sby`` files and count the reset cycle as step 0. A bounded task must pass every step up to its depth, an unbounded one must be proven, and a cover task must reach every cover point within its depth.

.. list-table::
   :header-rows: 1

   * - Run
     - Engine
     - Method
     - Depth
   * - ``node order``
     - smtbmc yices
     - bounded
     - 7 cycles
   * - ``node select``
     - smtbmc yices
     - bounded
     - 7 cycles
   * - ``node count``
     - smtbmc yices
     - bounded
     - 7 cycles
   * - ``node network``
     - smtbmc yices
     - unbounded, by induction
     - 5 cycles
   * - ``node cover``
     - smtbmc yices
     - cover
     - 20 cycles
   * - ``untied order``
     - smtbmc yices
     - bounded
     - 10 cycles
   * - ``untied count``
     - smtbmc yices
     - bounded
     - 9 cycles
   * - ``untied cover``
     - smtbmc yices
     - cover
     - 12 cycles
   * - ``refill prove``
     - abc pdr
     - unbounded
     - none
   * - ``refill cover``
     - smtbmc yices
     - cover
     - 30 cycles

The first step of the select can come in step 4, and a group can close in step 5. At 7 cycles the node proofs therefore cover the first three steps and closes after reset, which includes one group that closes and the next one starting, and tie requests that are raised and accepted. They do not cover a step that takes records settled by a tie reply, because a reply can be applied in step 6 at the earliest and its records taken in step 7. Two complete groups with a tie reply need 16 cycles, so they are left to the Verilator run of the same properties (Concurrent SVA).

The node cover task must reach these points:

.. list-table::
   :header-rows: 1

   * - Cover point
   * - The end marker of the second group leaves the node after a tie reply was taken, and both groups carried real records.
   * - The second group closes at the select after a tie reply was taken.
   * - A step takes two real records with equal full keys after a tie reply.

Induction on the node with the tie model is the task ``induct`` of the node proof (``make formal-induct``, depth 8), outside ``make formal``. It asserts the properties of the order, select and count tasks together, and invariants of both input stores: one-hot pointers, per-bank row selects that follow their pointer, the head ``count`` records before the tail and ``settled`` records before the settle pointer, at most 2 x ``w`` + ``lanes`` - 1 records held, and the group's slot and key length in every started store and in every block of the input queue. Every record keeps one bank and row while it is held, so these lines cover the pointers of the store. An unbounded proof also needs invariants that tie the stored records to the harness books (group numbers, consecutive sequences, sorted full keys), the ranks of settled records to their positions in the true merge counted from ``consumed``, the items of an outstanding request and the held reply of the tie model to the unsettled records at the same store positions, and the taken records in the network to the output books. These are not written, so the task is not part of ``make formal``.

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

Both checkers are instantiated in the testbench. The node checker needs the suffix of each output record for the order of tied keys, which only the testbench knows, and the scheduler checker needs the bus readiness of the issue model. The testbench ``formal/sva/tb_rh_formal_props.sv`` drives one node at the harness configuration (queue depth 5) and two four-leaf schedulers, each with its own issue model, for 100,000 cycles. Groups alternate between a slot with 8-byte keys and a slot with 16-byte keys, whose 4-bit prefixes tie often and carry a 2-bit suffix, and sequences run on across groups. A behavioral tiebreak engine answers each request from the testbench's key table after 1 to 8 cycles on a random engine, and the other engines carry random replies to other nodes. Output room is random. The leaf states and the bus of the first scheduler are random, and leaf states change slowly, so that waiting leaves often see several decisions. The second scheduler is steady: its bus takes every issue, and a leaf drops its eligibility only in the cycle after its issue, so its cycle bound is checked for the whole run. The run fails unless at least 100 groups, 1,000 records, 1,000 tie replies and 1,000 decisions of each scheduler pass, and unless the steady scheduler stayed steady.

Coverage
--------

``make coverage`` measures both shipped builds, small (FAN_IN 8, LANES 2, MAX_KEY 24) and default (FAN_IN 32, LANES 4, MAX_KEY 40), each on its own (``make coverage-small``, ``make coverage-default``). For each build it compiles the top-level testbench with Verilator line and user coverage, runs the ``top`` list, merges the coverage files and reports line and branch points per RTL file. A build fails below 90 % of lines or of branches, and on any cover bin of ``dv/tb/rh_tb_cover.sv`` that no case hits, unless the bin is excluded or the miss is listed in ``dv/tests/known_issues.txt``. It always fails when a step cannot run or its output cannot be parsed. Unit testbenches are not part of the figure.

Exclusions are listed with their reasons in ``dv/coverage_exclusions.txt``, by function for RTL lines and by bin, optionally for named builds only, for cover bins. Every exclusion must match a point, or the report fails. The RTL exclusions are three functions of ``rh_rungen_sort16`` that run only at elaboration. One cover bin is excluded, at the default build only. At FAN_IN 32 a third merge pass needs more than 1,024 runs, which no case of the list ``top`` reaches, so the three-pass bin is excluded there.

``make coverage-regress``, part of ``make regress``, counts the ``top`` cases of the default build together with the list ``regress``, whose ``three_pass_short_runs`` hits the three-pass bin, so that bin is not excluded there. Both builds of ``make coverage`` run side by side under ``make -j``, each with half of ``nproc`` jobs for compiling and for cases (``COV_JOBS``).

Cover points
~~~~~~~~~~~~

The cover bins are sampled in ``rh_tb_cover`` (``dv/tb/rh_tb_cover.sv``), which is bound to ``tb_top`` in every top-level build. Each bin must be hit at each build unless it is excluded.

.. list-table::
   :header-rows: 1

   * - Group
     - Sampled at
     - Bins
   * - ``cg_status``
     - every completion entry taken from ``rh_jobseq``
     - every status: OK, BAD_FIELD_COUNT, BAD_FIELD, FIELD_OUTSIDE, KEY_TOO_LONG, BAD_TRACE_LEN, BAD_RUN_LEN, SCRATCH_SMALL, ADDRESS_WRAP, WINDOW_OVERLAP, BAD_ALIGN, BUS_ERROR, WINDOW_FAULT, CHECK_ERROR, ABORTED
   * - ``cg_field``
     - every field of an extraction command
     - the ten field kinds (unsigned and two's complement of 1, 2, 4 and 8 bytes, binary32, binary64), crossed with ascending and descending
   * - ``cg_field_order``
     - every field of more than one byte
     - the eight kinds of 2 to 8 bytes, crossed with little- and big-endian
   * - ``cg_job``
     - every extraction command
     - one field, two to seven fields, eight fields
   * - ``cg_record``, ``cg_record_long``
     - every run generation command
     - 16- and 32-byte records, and 48-byte records where MAX_KEY exceeds 28
   * - ``cg_pass``
     - every final-pass group command
     - one, two and three merge passes
   * - ``cg_bus_error``
     - every R beat and B response with an error
     - read and write, crossed with SLVERR and DECERR
   * - ``cg_event``
     - aborts, commands and resets
     - an abort of a job in flight, an unmatched abort, an abort while a gather is open, a gather command, a reset with no job active and a reset in traffic

Mutants
-------

``dv/mutants/mutants.tsv`` is a table of deliberate test bugs, each a one-line fault given as old text, new text and the test that must catch it. ``dv/mutants/draw.py`` draws the lines of a unit's files with ``shuf`` from a fixed random source (the seed name ``rhine-mutant-draw``), half of them (rounded up) from control lines, that is lines that name a condition, a handshake, a count or a kill, and the rest from data lines. Lines inside assertions, declarations and loops are not drawn. The fault of each line is the first operator of a fixed list that applies to it (``==`` to ``!=``, ``&&`` to ``||``, ``<=`` to ``<``, ``+ 1`` to ``+ 2``, ``1'b1`` to ``1'b0``, a dropped ``~`` or ``!``, and the like). Draws only add rows. The table is committed before a row is run, and a row leaves it only when its line is gone or it does not build. A row whose line moves with a change to its file follows the line.

``make mutants`` applies every row to its own copy of the committed tree with ``dv/mutants/run.sh`` and runs the row's test on that copy, ``MUTANT_JOBS`` rows at a time, and ``dv/mutants/report.py`` reads the results. A row is killed when its test fails, by a check, an assertion or the testbench's cycle watchdog. A build error and the wall-clock limit of a row (``MUTANT_TIMEOUT``) are no kill and fail the target. A survivor fails the target unless it is waived, at most two rows, each with its reason in ``dv/mutants/waivers.tsv``, or listed with its reason in ``dv/unit/known_issues.txt``. A row whose test is ``eqy-ID`` or ``sby-ID`` is settled by an equivalence proof (below), reported as proven and never as killed, and a row whose proof fails or ends undecided fails the target. A waiver rests on a written argument only where no proof could be had. The test of a row must build the row's line, so a row in logic that exists only at LANES 8 names a test at LANES 8.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

``make eqy-ID`` and ``make sby-ID`` run ``dv/mutants/equiv/prove.sh`` on row ID. The script takes the row's file, line, old and new text from the table and writes both versions of the file into the proof folder, whichever of the two the tree holds, so the proof runs the same in the repository and in the mutant copy of ``run.sh``. The proof configuration is ``dv/mutants/equiv/ID.eqy`` or ``ID.sby``. The RTL is read with ``read_slang`` and ``SYNTHESIS`` defined, so the design's own concurrent assertions take no part. A proof that fails, ends undecided or runs past ``PROOF_TIMEOUT`` (600 s per run) fails the row.

eqy is used where the fault changes only combinational logic and every register keeps its name and reset value (M01). Its ``sat`` strategy then matches every register of the two copies and proves their next states and the outputs equal, which covers the sequential behaviour. ``rh_fifo_depths`` builds ``rh_fifo`` at depths 1, 2, 3, 4, 8, 16, 32 and 64 with an 8-bit entry, which gives every counter width from one to seven bits. The entry type sizes only the storage, which the fault does not touch.

A fault on a reset value or on a register that is written before it is read (M49, M50, M51) is proven by an SBY miter. The harness (``rh_tiebreak_context_miter``) instantiates the original and the mutant, whose module is renamed, on the same inputs, and asserts in every cycle, in reset and out of it, that every output of the two is equal. Its assumptions are these:

- Reset is asserted in the first cycle. The inputs, including reset, are otherwise free, so reset under traffic and inputs outside the caller's protocol are covered.
- The registers without reset (the request and word registers behind ``rh_gated_reg``) power up with the same contents in both copies.
- For M50 alone, ``dead_o`` is compared only while ``busy_o`` is asserted. The mutant's ``dead_o`` is high in reset and in the first cycle after it, while the context is idle. Its only reader, ``rh_tiebreak_engine``, uses it to mask ``finish_o``, which an idle context never asserts.

The miter is built at the tree configuration of ``test-mtree-f8l4`` (FAN_IN 8, LANES 4, MAX_KEY 40) with the package's request types, once with two word registers per slot as in the root context and once with one as in the others. Yosys flattens it and ``opt`` merges the registers that the two copies compute alike, which keeps the problem small. ``abc pdr`` then proves the assertions unbounded.

M57 is not equivalent. It also moves the head pointer when a buffered read is refused, so a port whose buffered read is refused presents the other entry in the next cycle. ``fetch_f8_l8_random`` does not reach that case, so the row names ``fetch-run-granule_port_l8``, which refuses buffered reads several cycles in a row.
