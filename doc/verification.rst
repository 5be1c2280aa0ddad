Rhine-MSE top-level verification
================================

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
     - Instantiates ``rh_top`` with the configuration given by ``RH_FAN_IN``, ``RH_LANES`` and ``RH_MAX_KEY``, drives clock and reset, runs the case script, dumps results and prints measurements. It also holds the reset checks and the cycle watchdog.
   * - ``rh_axi_mem_model``
     - ``dv/tb/rh_axi_mem_model.sv``
     - AXI4 slave over a sparse byte memory. Random or fixed latency per burst, reordering across IDs with order kept within an ID, random stalls on AR, R, AW, W and B, and SLVERR or DECERR injection by address range or rate. It checks INCR bursts of full, beat-aligned beats, at most 1 KiB, no 4 KiB crossing, WLAST on the last beat, AxCACHE and AxPROT zero, and stable payload while VALID waits for READY.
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
   * - Write strobes
     - Every strobed byte lies inside the exact extent of a write window of a job in flight, or inside the exact completion ring area for client 0.

The monitor cannot tell which job issued a request, so a request is accepted when it fits a window of any job in flight. Cases place the jobs of one case apart by at least 4 KiB, so a request of one job cannot fit another job's window by accident.

Reference model and independent check
-------------------------------------

``dv/model/rh_model.py`` predicts one job from its descriptor, its header array, the configuration and GLOBAL as it stood when the job was accepted. It covers validation in the specified order, key normalization for every field type, size, byte order and direction, the stable sort, run length and pass planning, scratch need, the windows, the index list, the gather output, the scratch regions left by the last pass that wrote each of them, and the completion entry with its index checksum.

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

Aborted jobs must complete with ABORTED, count 0 and checksum 0, unless their completion was written before the ABORT write. The detail field of ABORTED is not checked, because the specification does not define it. A bus error must give BUS_ERROR with the unit and AXI response in the detail field.

Test plan
---------

``make -f dv/top.mk test-top`` builds the testbench at the default configuration (FAN_IN 32, LANES 4, MAX_KEY 40) and the small one (FAN_IN 8, LANES 2, MAX_KEY 24) and runs every case of the list ``top`` on both. Jobs whose key is longer than MAX_KEY are expected to complete with KEY_TOO_LONG. Unless a case says otherwise, the memory answers reads after 1 to 40 cycles and writes after 1 to 20 cycles, reorders across IDs and stalls each channel 15% of the time.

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
     - Three merge passes with the run length capped by GLOBAL.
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

Measurements
------------

``make -f dv/top.mk measure`` runs the list ``measure`` at the default configuration. The memory answers every read after exactly 200 cycles and every write after 20 cycles, with no stalls and no reordering.

The rate at the root is not visible at the ports, so it is taken from the final pass. The monitor counts the bytes of index-list write beats of a job and divides the number of indexes by the cycles from its first to its last index write beat. The changeover figure counts the cycles without a W handshake between the last index write beat of the first job and the first index write beat of the second.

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
   * - ``uc3_changeover_idle``
     - 16,384 8-byte keys followed by 8,192 20-byte keys
     - ``uc3_changeover_idle_cycles``
     - at most 256

Every measurement is also checked for exact output, as in the test list.

Known issues
------------

``dv/tests/known_issues.txt`` lists failures that stay in the suite. Each line gives a case (or ``*``), a configuration (or ``*``), a pattern and the reason. A failing case is reported as KNOWN-FAIL, and does not fail the target, only when every one of its failure lines matches a pattern listed for it, so a new failure in the same case still fails.

Build and run time
------------------

The testbench is compiled with ``-O0`` (``TB_OPT``), because the generated model of the default configuration is about 80 MB of C++. On a shared machine with a load of about 18, the default build took 11.5 minutes and the small build 4 minutes, and ``survey_shot_order`` ran for about 250 seconds at the default configuration. The ``test-top`` list therefore runs well past five minutes at the default configuration.
