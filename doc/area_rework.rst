Tie path, stream-buffer ports and merge node rework
===================================================

The rework replaced the row ports of the stream buffers and the shifted node stagings, and every part of it is built. ``rh_tiebreak`` compares word-serially on 32 engine word ports. ``rh_fetch`` keeps eight word banks per leaf, serves the word ports through request buffers and the write granule ports of ``rh_write``, and registers each read beat once for all leaves. Its record queues have 64 rows at the default. ``rh_write`` reads granules (``rh_write_read``), ``rh_mtree_node`` keeps its records in input stores written in place, and the top level connects the engines and ``rh_write`` to ``rh_fetch``. The architecture manual (Rhine-MSE architecture) describes the units as built and rules where the two documents differ in detail. This note keeps the design reasons, the budgets and the estimates behind the rework.

The engines read 8-byte key words through 32 word ports, and the stream buffers are split into eight word banks per leaf, so that many word reads proceed per cycle in every leaf. An engine context keeps one word per item, the word of the compare in progress, and compares word-serially, most significant word first, only while ties remain. ``rh_write`` reads one 16-byte granule per lane and cycle. The request protocol of the nodes did not change. A merge node keeps its staging in a store written in place and read through pointers.

Stream-buffer banks
-------------------

Each leaf keeps its 4 KiB stream buffer in eight word banks. Word w of the buffer (w = 2 x g + h for granule g and half h, 512 words) lies in entry e = w div 8 of bank 2 x (g mod 4) + (h xor (e mod 2)). Each 16-byte granule stays inside one bank pair (banks 2q and 2q + 1, q = g mod 4), and any four consecutive granules lie in four different pairs, so at ``lanes`` 2 and 4 the granule reads of one cycle never collide with each other. The two halves of a granule swap banks in odd entries, which spreads the same key word of consecutive records over at least four banks. Every bank has one write port and one read port.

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

A beat from the read master is written into one leaf per cycle. It is registered once for all leaves, together with the leaf that owns its AXI ID and the buffer position it fills, and each word w of the beat is written into its bank of that leaf as above. This one register replaces the per-leaf copy of every beat that the timing rework of ``rh_fetch`` had added, because only one leaf takes a beat in any cycle. The leaf decodes the beat for its record queue and registers the queue writes.

Word and granule ports
----------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Number at the default
     - Carries
     - Reaches
   * - Engine word port
     - 32 (``RhEngineWordPorts``)
     - one 8-byte word
     - the leaf word output of its class (port mod 4) in any of the ``fan_in`` leaves
   * - Leaf word output
     - 4 per leaf (``RhLeafWordOutputs``), 128 in all
     - one 8-byte word
     - any of the eight banks of its leaf
   * - Write granule port
     - ``lanes`` (4)
     - one 16-byte granule
     - any bank pair of any leaf

A word request carries the leaf, the word address, a root flag and the tag of its slot and register. A granule request carries the leaf and the granule. Each engine port writes its word requests into a request buffer in ``rh_fetch`` with two entries for the root's reads and three for the reads of other nodes, and it writes no read for which the buffer has no free entry. The banks are granted from the buffer entries, so the loop from a request to its grant and back stays inside ``rh_fetch`` and never runs through ``rh_tiebreak``. A request is granted at the earliest in the cycle after it is written, and its word appears on the port two cycles after the grant, together with its tag. The column and leaf picks are registered in the grant cycle, so the read cycle holds only the macro output, an 8:1 AND-OR in the leaf output and a ``fan_in``:1 AND-OR in the port. Word grant path gives the pipeline from the port's present register to the registered grant.

A write granule request is presented from a register of ``rh_write``. At ``lanes`` 2 and 4 the bank map lets every write read be granted in the cycle in which it is presented, so ``rh_write`` needs no grant. At ``lanes`` 8 a write read can be refused, and ``rh_fetch`` then holds it in a request buffer like those of the engine ports, with ``rh_write`` waiting while the buffer is full.

Each leaf grants its banks in this order every cycle:

#. Write granule reads. The lowest write port wins a bank pair, and every write port that asks for the same pair and entry shares the read. At ``lanes`` 2 and 4 no two write reads of one cycle ask for one pair at two entries.
#. Engine word reads. Each of the four leaf word outputs picks, among the presented reads of the ports of its class that ask this leaf for a bank pair not held by a write read, the root's read first and then the lowest port number. A port presents its root reads before the others, so a root read never waits behind refused reads of other nodes. An output whose pick needs a bank that a lower output has taken at another row is refused in that cycle. Reads of the same bank row share.

A refused read stays in its buffer and is presented again, in the next cycle when its port has no other read of its kind. Each of the eight banks serves one read per cycle, so a leaf gives up to four engine words and the write granules of its free bank pairs in one cycle.

Word grant path
---------------

The grant of an engine word read is a two-stage pipeline. A port presents one read from a register, every leaf decides its grants from those registers alone and registers them, and the port learns the grant in the next cycle. No path runs from an engine port through the leaves and back to it within one cycle, and the four class picks of a leaf are formed side by side. The write granule ports keep such a path at ``lanes`` 8 only (see Leaf decision).

.. list-table::
   :header-rows: 1

   * - Cycle
     - Port
     - Leaf
   * - w
     - The engine writes read R into a free entry. If R is the entry chosen for presentation, it is loaded into the present register in the same edge.
     -
   * - t (t >= w + 1)
     - The present register holds R, its leaf one-hot and its bank one-hot.
     - The leaf named by the one-hot decides. Its grants, bank rows (into the macros), column picks and granule picks are registered at the end of t.
   * - t + 1
     - Sees the grant of R, the OR of the leaves' grant registers. A granted R leaves its entry, and a refused R waits again. The present register holds another read, or R again.
     - The macros give the rows read. Leaf word output c takes its column pick.
   * - t + 2
     - The word and the tag of R are on the port.
     -

The port entries and registers are:

.. list-table::
   :header-rows: 1

   * - Register
     - Width at the default
     - Meaning
   * - root entries
     - 2 x 26 (``RhWordRootEntries``)
     - The root's reads. The root credit is set while one of them is free.
   * - other entries
     - 3 x 26 (``RhWordPortEntries``)
     - Reads of other nodes. The credit counts their free entries.
   * - age order
     - 5 x 5
     - Which entry was written first.
   * - present register
     - 1 valid, 5 entry, 1 again, 32 leaf one-hot, 8 bank one-hot, 9 address, 1 root, 6 leaf, 10 tag
     - The read presented to the leaves in this cycle and the entry it came from.
   * - in-flight register
     - 1 valid, entry, 6 leaf, 10 tag
     - The read presented in the last cycle, whose grant arrives in this cycle. Its leaf selects the word at t + 1.

At the end of every cycle the port chooses the read to present next among its held entries, after the grant seen in this cycle has freed its entry. Root reads go before the others. Within each kind the oldest read other than the one in the present register goes first, and the read in the present register, whose grant is not yet known, is chosen again only when no other read of its kind waits. It is then presented with ``again`` set. A leaf takes a read marked ``again`` only if its own grant register for that port is clear, that is if it refused the same read in the cycle before, so a read is never granted twice, and a refused read is decided again in the next cycle whenever its port has nothing else of its kind to present. A read presented again after its grant reads no bank, and its entry is freed in that cycle, so it is not in flight in the next. A read written in this cycle can be chosen at once. Exactly one word with its tag returns for every read written.

The credit is registered from the entries after the grant of this cycle, so an entry freed by a grant seen in cycle t + 1 can be written again in cycle t + 2 and presented in t + 3. An entry therefore serves one read every three cycles, and the three other entries keep a port at one read a cycle. The two root entries take two root reads every three cycles, where the single root entry took one every two before.

Leaf decision
~~~~~~~~~~~~~

Every input of the decision is a register: the present registers of the ports and, for write reads, the register of ``rh_write`` at ``lanes`` 2 and 4 or the head of the granule port buffer at ``lanes`` 8. In each leaf:

#. Write granule reads take their bank pairs as before. The lowest write port wins a pair, write ports on the same pair and bank row share it, and the granule picks are registered. Each granule port decodes the leaf field of its read to a one-hot once, and each leaf takes the write reads that carry its bit.
#. Port p asks this leaf when its present register is valid, its leaf one-hot has this leaf's bit, and it is not a read marked ``again`` that this leaf granted in the cycle before. No leaf compares leaf fields. A word read is open when it asks and no write read holds its bank pair in this cycle, at any row.
#. Each of the four classes (port mod 4) picks among its eight open reads, the root's first and then the lowest port number. The four picks are made at once and do not depend on each other.
#. Class order resolves the banks. For every bank the lowest class whose pick lies in that bank sets the bank row. A higher class whose pick lies in the same bank is granted when its row is that row and refused otherwise. This is formed over the one-hot banks of the four picks, six pairwise compares in parallel, and gives the grants of the chained picks exactly.
#. A granted class grants every open read of its class in this leaf whose word address equals that of its pick. Reads of other classes on the same bank and row are granted by their own class picks, and the bank serves them with one read.

The grant registers of the 32 ports, the bank rows at the macro inputs, the column picks of the four outputs and the granule picks are all loaded at the end of the decision cycle. The write reads are the only input of the decision that comes from outside the unit, so the input path of ``rh_fetch`` runs from the granule request through the leaf decode of the granule port, the pair pick and the open check into the class picks and a bank address. It is the worst path of the unit, with +8.6 ps at the default before placement (``make syn-unit-synth-rh_fetch`` on 6ba74b3). If placement takes that margin, the write reads can be registered at the port of ``rh_fetch`` at the cost of one cycle of granule latency, which ``rh_write`` would have to cover with one more read tag. At ``lanes`` 8 the granule port buffer still takes its grant in the cycle in which it presents, a loop through the leaves that the shipped builds (``lanes`` 4 and 2) do not contain.

Cases
~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Behaviour
   * - Refused read
     - R is presented in t and refused. If no other read of its kind waits, R is presented again in t + 1, marked ``again``, and its leaf, whose grant register for the port is clear, decides it afresh, as a refused read was decided again in the next cycle before. Otherwise the port presents the other read in t + 1, and R is presented again in t + 2 at the earliest, because root reads and older reads of its kind go first.
   * - Read presented again after its grant
     - R is granted in t and presented again in t + 1, because nothing else of its kind waits. Its leaf sees its own grant register for the port set and does not take R, so R is neither granted nor read twice. The port sees the grant in t + 1, frees the entry, and R is not in flight in t + 2. A root read granted on its first presentation is always presented once more in this way when no other root read waits, which costs its port one cycle.
   * - Two reads of one class in one leaf at two words
     - The class takes the lower port in t. The other read is refused, presented again in t + 1 if its port has nothing else, and granted then, so the class serves k such reads in k cycles.
   * - Two ports on one word, same class
     - Both present in t. The class pick takes the lower port (or the root's read). The other port's read has the same address, so both are granted in t, the bank reads once in t + 1, and both ports receive the word in t + 2 with their own tags.
   * - Two ports on one word, different classes
     - Each class picks its own read. The bank and row agree, so neither is refused, and the bank serves both with one read. This holds when each read is its class's pick. A read that its class does not pick is refused like any other.
   * - Two classes on one bank, different rows
     - The lower class is granted and sets the bank row. The higher class is refused in t, and its read is presented again in t + 1 when its port has nothing else of its kind. Its class may not pick a second read in t, so its output is idle in t + 1.
   * - Word read on a pair held by a write read
     - Not open in that cycle, so it never takes part in a class pick, even at the write read's row. The engines lose the sharing with write reads that the earlier rule gave. It is given up so that the check needs no row compare per port, only the AND of the port's pair one-hot with the held pairs. At ``lanes`` 8 a pair row holds granules g and g + 4, so an engine read of the record after the one being written can now be refused.
   * - Kill of a slot while a read is in flight
     - ``rh_fetch`` does not kill word reads. A read in a present or in-flight register, or waiting in an entry, is decided and returns its word with its tag, whether the slot of its leaf is being killed or the leaf already holds another run. Banks have no reset and no kill, so the word may be stale. ``rh_tiebreak`` drops the words of a killed context by their tag, and frees the context once none of its reads is buffered or in flight, so no late word reaches a reused context.
   * - Reset
     - Entries, present, in-flight and grant registers are reset empty. No grant is registered in the first cycle after reset, because no read is presented in it.

Read rates
~~~~~~~~~~

A port presents one read a cycle while it holds a read, so with no refusals it reads one word a cycle from its three other entries. A refused read is decided again in the next cycle unless its port presents another read then, so a refusal costs one port cycle, as before, and the port cycles per word of the table under Read budget at use case 2 stand. So do the issue cycles of a step, because a class with k reads in one leaf serves them in k cycles. What the registered grant adds is the second presentation of a granted root read, one port cycle for each root read when no other root read of its port waits. At level 0 that is at most 3.23 port cycles per cycle, so the ports need at most 24.07 + 3.23 = 27.30 of the 32 that they supply, 85 %. A leaf still gives up to four engine words and the write granules of its free pairs in a cycle, so its 128 word outputs carry the 16.15 words per cycle of the budget at 13 % each, as before.

The root round trip keeps its 11 cycles without conflicts. The root context writes the reads of word 2 into the second root entries in cycle 2, they are presented in cycle 3, and their words reach the slot registers in cycle 5, one cycle before the low half of word 1 is compared, so the compares of word 2 follow in cycles 7 and 8 as before. A refused root read is decided again in the next cycle, so the conflicts cost what they cost before. ``make measure`` gave 1.32 records per cycle for 24-byte keys whose second suffix word decides (``uc2_second_suffix_word_rate``) with the earlier grant, where the budget model gives 1.58, and gives 1.26 with the registered grant (on ced33a2). Use case 2 falls from 1.62 to 1.56 and the ties in groups of four from 0.95 to 0.87. Which of the changes costs these cycles (a granted root read presented once more, a refused read of another node that waits behind another read of its port, or the sharing with write reads given up) has not been traced. At ``lanes`` 8 a port carries up to four root reads of one request (slots i and i + 32, words 1 and 2), which the two root entries take in cycles 1, 2, 4 and 5, where the single entry took them in cycles 1, 3, 5 and 7.

Bank logic and cell estimate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rh_fetch_bank`` alone at the default synthesizes to 15,682 cells (``make syn-unit-synth-rh_fetch_bank`` on 96837a4), and a generic Yosys count splits it as follows. The two data selects, four leaf word outputs of 8 x 64 inputs and four granule lanes of 4 pairs, are the expected 4,096 AND-OR inputs. Two parts were not:

- The beat write chose each bank's word with a priority chain over all words of the beat, with a condition on the row that synthesis did not reduce, 3,712 multiplexer bits. A bank's word depends only on the low bits of the row, so it is now a table formed at elaboration and a 2:1 select at ``lanes`` 4 (512 bits).
- Each granule lane swapped the halves of every pair before the pair select, 2,048 multiplexer bits, where one swap after the select (512 bits) gives the same word. The swap has since moved to the granule port, which knows the granule's entry parity, so it is built four times in the unit instead of 32 times.

With both fixed, the grants are unchanged and the bank takes 10,061 cells (``make syn-unit-synth-rh_fetch_bank`` on 2c52439). Of the rest, the chained word grants are about 4,100 generic cells: the bank and row of each pick are written into arrays at a variable index and read back by the next class, and every port compares its row with the row of its pair. The parallel class order and the pair check without a row compare replace that logic.

Both levels of the word select are counted. Three arrangements were compared:

.. list-table::
   :header-rows: 1

   * - Arrangement
     - Leaf level
     - Port level
     - AND-OR inputs, x 64 bits
   * - 8 banks to 4 class outputs in each leaf, 32 leaves to one word at each port (kept)
     - 32 x 4 x 8
     - 32 x 32
     - 2,048
   * - no leaf level, each port from all 256 banks
     - 0
     - 32 x 256
     - 8,192
   * - each class on its own bank pair, each port from 32 leaves x 4 outputs
     - 32 x 4 x 2
     - 32 x 128
     - 4,352

The two-level select is the cheapest. For the granules the port level over the bank pairs directly (4 x 128 pairs) would take 512 inputs of 128 bits against 640 for the two levels, and is left for a later change because it moves the leaf interface.

.. list-table::
   :header-rows: 1

   * - Part
     - Count
     - Cells
   * - leaf word outputs
     - 32 leaves x 4 outputs x 8 banks x 64 bits x 0.755
     - 49,480
   * - engine port selects
     - 32 ports x 32 leaves x 64 bits x 0.755
     - 49,480
   * - granule halves in the leaves
     - 32 leaves x 4 lanes x 8 banks x 64 bits x 0.755
     - 49,480
   * - granule port selects and half swaps
     - 4 ports x 32 leaves x 128 bits x 0.755, 4 x 256 x 1.17
     - 13,568
   * - beat writes
     - 32 leaves x 512 bits x 2 inputs x 1.17
     - 38,339
   * - leaf decisions
     - 32 leaves x about 1,200 (write pair picks, 32 open checks, four class picks, six class compares, sharing compares, bank rows)
     - 38,400
   * - grant and pick registers
     - 32 leaves x (32 grants + 32 column picks + 16 granule picks + 8 others) x 3.78
     - 10,644
   * - engine port registers
     - 32 ports x (5 entries x 26 + 73 present + 22 in flight + 20 age) x 3.78, control 32 x 150
     - 34,435
   * - port responses
     - 32 x (64 + 10 + 1) x 3.78 and 4 x 129 x 3.78
     - 11,022
   * - word and granule paths in all
     -
     - about 295,000

The word and granule paths come to about 295,000 cells. As built, ``make syn-unit-synth-rh_fetch`` on 61ecb15 gives 298,130: 200,324 for the 32 ``rh_fetch_bank`` (about 6,260 a leaf), 84,018 for the word ports and 13,788 for the granule ports. With the leaf output read from the record queues the unit has 470,518 cells and meets 400 MHz before placement, +151.7 ps at its ports and +251.8 ps flop to flop (Synthesis and layout, Units). The beat write is about 13 % of the word and granule paths. It could be done once for all leaves on the shared beat register if that register also carried the parity of the row that the beat fills, which is leaf state outside this change.

Engines
-------

``rh_tiebreak`` keeps four engines. Each engine has one compare array and two contexts, so eight contexts in all. Context 0 of engine 0 takes only requests of the root, and every root request goes to it. The root never has two requests outstanding, so one context is enough for it. The other seven take the requests of the other nodes, the highest level first and round robin within a level, as before the rework.

A context has S = 2 x ``w`` + 4 slots (28 at the default): one for each of the 2 x ``w`` items and four end slots that read word 0 of A[NA - 1], A[0], B[NB - 1] and B[0], in this order, so that in a full request an end slot and its item use different leaf word outputs. Slot i of context c uses engine port (i + S x c) mod 32. At the default the 28 slots of a context therefore lie on 28 different ports, and no port data need a crossbar on the engine side. A port serves up to ceil(8 x S / 32) slots, 4 at ``lanes`` 2, 7 at the default and 13 at ``lanes`` 8, where two slots of one context can share a port and are read in turn. Every cycle a port writes one pending read for which its buffer has a free entry, the root's first, then that of the slot whose node is at the highest level, then the lowest context. A freed entry is seen by the port in the cycle after its grant, through a register in ``rh_fetch``, so the two entries for other nodes keep a port at one read a cycle, and the root entry takes a read every second cycle. The returned word is loaded into the slot's 64-bit register, which holds only the word of the step in progress. The root context keeps two such registers per item slot (see Root round trip).

Compare order
~~~~~~~~~~~~~

A context compares in word steps, most significant word first. In each step every valid item is read that is still in a cross pair whose order is open.

#. Step 1 reads word 1 of every item and word 0 through the four end slots. A and B are each sorted, so when the four end prefixes are equal every item has the same prefix, every pair ties in word 0, and word 0 of the other items is never read. Otherwise the context clears the pair flags that word 1 set, reads word 0 of every item, compares it, and reads word 1 again only for the items still tied.
#. Step k + 1 reads word k + 1 of the items that are in a pair still tied after the high half of word k. The last word masks the bytes past ``key_len``.
#. Pairs tied through the last word are ordered by run id.

The array compares 32 bits a cycle, the high half of the word and then the low half. It holds ``w`` x ``w`` pair compares (144 at the default, 36 at ``lanes`` 2 and 576 at ``lanes`` 8), each with a decided and a less flag kept per context. The next step's reads are written into the request buffers after the high half, so a word step takes five cycles without conflicts: request, grant, bank read, port data into the slot registers, and the compare. The two halves of a word are compared in consecutive cycles, and the array passes to the other context only between words. When both contexts are ready, the one whose node is at the higher level goes first, so its compare waits at most the one cycle in which the other finishes a word. The words of the next step reach the slot registers four cycles after the high half, so they never overwrite a word whose low half is still to be compared.

The root context does not wait for the compare. It writes the read of the next word of an item as soon as one of the slot's two registers is free, that is once the low half of the word it held has been compared, and the port's root entry is free, and each word goes into the register that it was read for. When the end prefixes differ, it drops the words read ahead and starts again from word 0 in the same way.

The co-ranks, positions and settled counts are then formed from the less flags as before, and the reply register is loaded. ``tied`` is set when the end prefixes are equal or some cross pair is equal in word 0.

Root round trip
~~~~~~~~~~~~~~~

The root round trip with 24-byte keys whose first suffix word ties, without conflicts:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - Request valid at the root, accepted into the root context.
   * - 1
     - 28 reads into the root entries of the request buffers: word 1 of every item, word 0 of the end items.
   * - 2
     - Those reads granted.
   * - 3
     - Bank reads of word 1. The 24 reads of word 2 into the root entries.
   * - 4
     - Words 1 on the ports, loaded into the first slot registers. Reads of word 2 granted.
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

When word 1 decides every pair, the reply is loaded in cycle 7 and the round trip takes 9 cycles.

Requests and replies
--------------------

The request protocol of the architecture manual (Tie path, Node side and Requests and replies) did not change: ``w`` = 3 x ``lanes`` items per input, ranks only for settled records, the settled counts, the ended flags, the request tag, and the rule that a request never crosses an end marker. The engines read words where they read rows before, and nothing in the request or the reply depends on that. The only change is the reserved root context. Kills act on contexts as before: granted reads of a killed context still arrive and are dropped, it sends no reply, and it is freed once no read is in flight. Its reads that wait in a request buffer are granted and dropped in the same way, so the context is freed once none of its reads is buffered or in flight.

``rh_write`` and ``rh_check``
-----------------------------

``rh_write`` reads the granules of a root block in record order, granule n of the block on write port n mod ``lanes``, so a block takes one cycle per ``lanes`` granules. The reads of a block start once every read of the block before it has been presented, and the four block entries let them start while that block is still being joined. A final pass reads every granule that holds key or index bytes, because ``rh_check`` compares full keys. That is every granule of the record.

.. list-table::
   :header-rows: 1

   * - Record
     - Granules read
     - Read rate at ``lanes`` 4, records per cycle
     - Write bus, intermediate pass
     - Final pass with full keys to ``rh_check``
   * - 16 bytes
     - 1
     - 4.00
     - 4.00
     - 4.00
   * - 32 bytes
     - 2
     - 2.00
     - 2.00
     - 2.00
   * - 48 bytes
     - 3
     - 1.33
     - 1.33
     - 1.33

The write reads of one leaf in one cycle belong to one run, and because a block is in record order they are at most ``lanes`` consecutive granules, which the bank map places in different pairs. At ``lanes`` 2 and 4 no write read is therefore refused, whatever the mix of runs, and the rates of the table hold exactly. At ``lanes`` 8 the eight granules of one cycle can span two rows of a bank and lose a cycle. Use case 1 needs 3.6 records per cycle of 16-byte records and gets 4.0. The final pass of 32-byte records reads at 2.0 records per cycle and that of 48-byte records at 1.33, against the 1.25 of the use case 2 budget.

Read budget at use case 2
-------------------------

The budget is worked at the default (``lanes`` 4, ``w`` 12) with 24-byte keys in 32-byte records, every prefix tied, five levels, and a root rate of 1.25 records per cycle. Each level then moves 1.25 records per cycle. A full request settles 20.13 records on average (the sum under Budget at use case 2 in the architecture manual), so each level sends 1.25 / 20.13 = 0.0621 requests per cycle.

A request reads 24 + 4 + 24 = 52 words when the first suffix word ties and the second differs, as the use case states, and 24 + 4 = 28 words when the first suffix word already differs, as the ``make measure`` case draws it. The table uses 52.

The issue cycles and port cycles come from a bank model of one request: the runs of each item drawn among the node's runs, consecutive records of one run at consecutive positions, the bank and output rules above, and 2.5 granule reads per cycle of ``rh_write`` at random places, over 20,000 requests per level. A port cycle is a cycle in which a port presents a read, granted or refused. This model was run outside the project, and ``make measure`` gives the rates of the RTL. It used an earlier bank map that placed granule g in pair (g + e) mod 4. A second bank model of the map above gives the root 2.15 and 1.95 issue cycles against 2.08 and 1.95 for the earlier map, so the table stands.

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

Words per cycle needed are 0.0621 x 52 = 3.23 per level. The supply of a level is what the 32 ports leave after the levels above it. Every port serves the higher level first, but a leaf output ranks only the root first and then the port number, so below the root the column is an upper bound. The deep levels need more port cycles per word, because their items crowd few leaves: at level 4 the 12 items of an input come from one run, so four leaf word outputs take at least three cycles. The 128 leaf word outputs carry the 16.15 words at 13 % each, and the 256 banks, with the 5 bank reads per cycle of ``rh_write``, are 8 % busy. By this table the ports are 75 % busy. With the first suffix word drawn at random, the need is 13.34 port cycles per cycle, 42 %, and about 15 with the 24 reads of word 2 that the root then makes ahead in vain.

The root bounds the rate. Its round trip is the 11 cycles above without conflicts, 12.4 cycles with the conflicts of its reads by the second bank model, and about 0.4 cycles more on average for the array. The other context of engine 0 holds the array in about 18 % of the cycles (one seventh of the 0.25 requests per cycle below the root, 5 array cycles each) and can delay each of the two words by one cycle. The root therefore settles 20.13 / 12.8 = 1.58 records per cycle against the 1.25 needed. Without the reads ahead, each word step of the root would take the five cycles of the other contexts, the round trip would be 14 cycles without conflicts and 16.4 with them, and the root would settle only 1.23 records per cycle. With the first suffix word at random the round trip is 9 cycles plus about 1.5 for conflicts and the array, 1.9 records per cycle.

The levels share ports, leaf outputs, banks, arrays and contexts, so a cycle model of all five levels at once was run as well, outside the project, with the port rules of an earlier version of this design, in which a request was granted in the cycle in which it was presented: the root in its own context with a 12-cycle round trip when nothing conflicts, the other levels sending 0.0621 requests per cycle each at random, and ``rh_write``'s 2.5 granule reads per cycle. Over five seeds of 40,000 cycles it gives:

.. list-table::
   :header-rows: 1

   * - Level
     - Mean cycles from request to reply
     - 99th percentile
     - Cycles a request may take at 1.25 records per cycle
   * - 0 (root)
     - 14.1
     - 16
     - 16.1
   * - 1
     - 18.9
     - 31
     - 32.2
   * - 2
     - 23.4
     - 46
     - 64.4
   * - 3
     - 32.2
     - 76
     - 128.8
   * - 4
     - 66
     - 211 to 273
     - 257.7

A node at level l moves 1.25 / 2^l records per cycle and settles 20.13 per request, so it may take 20.13 x 2^l / 1.25 cycles per request. In that model the root gives 1.43 records per cycle. The ports are 71 % busy (22.7 port cycles per cycle). The contexts are the tightest resource: 6.6 of the 8 are busy on average, so a request below the root waits about 10 cycles for one. With the first suffix word at random, the ports are 47 % busy and 3.1 contexts are busy. A second cycle model of the five levels, also run outside the project, follows the rules of this document, with the request buffers, the reads ahead of the root and the bank map above. It gives the root 1.58 records per cycle, 7.4 of the 8 contexts busy, and mean cycles from request to reply of 24, 27, 35 and 90 at levels 1 to 4 (99th percentiles 37, 49, 77 and 368). Run with the earlier port rules it gives 1.41 at the root, 7.7 contexts busy and 200 cycles at level 4, and at 0.9 times the request rate it agrees with the table above. In both versions the contexts saturate at 1.1 times the request rate of the budget, so they are its smallest margin.

Two cases are reported and not required. With 40-byte keys whose suffix words all tie but the last, a request needs four word steps. The root reads words 3 and 4 as its registers free up, and its round trip grows to about 17 cycles without conflicts and about 21 with them, about 0.95 records per cycle. With random suffix words the 40-byte case runs as the 24-byte one. With prefixes tied in groups of four the end prefixes mostly differ, so a request reads word 0 of every item and then word 1 of the tied items. The root round trip is then about 16 cycles without conflicts and about 19 with them, about 1.05 records per cycle at 20 settled records a request, where the row-port engines before the rework gave 1.66 (``make measure``).

Write progress
--------------

Write progress never depends on the engines. At every bank a write granule read is granted before any engine read, and an engine read is granted on a bank only when no write read holds its bank pair. Write reads therefore lose only to lower write ports on the same bank pair at another entry, which the bank map rules out at ``lanes`` 2 and 4, so there every write read is granted in the cycle in which it is presented. At ``lanes`` 8 the lowest pending write port is granted in every cycle. A block holds at most 3 x ``lanes`` granules, so its reads end within 3 x ``lanes`` cycles of its first read, and ``rh_write`` waits only for the root, its four block entries and the write channel.

The engines make progress too. A refused engine read stays in its request buffer and is presented again, and a leaf word output grants a read in every cycle in which one of its class is presented and its bank is free. A bank is held against the engines only by write reads, which stop once the root FIFO is empty. A read can be passed over by reads of the root and of lower-numbered ports. Each of those belongs to a request in flight, and new requests come only from nodes that receive records. While a node waits on the refused read, its parent and every node above it run out of records from that side and stop, the other subtrees stop once the FIFOs above them are full, and the requests in flight end, so every engine read is granted. No cycle of waits can form, because write reads wait for nothing that engines hold.

.. list-table::
   :header-rows: 1

   * - Check
     - Where
     - Property
   * - ``write_first``
     - ``rh_fetch_bank``, concurrent assertion
     - No engine word read is granted on a bank in a cycle in which a write granule read holds its bank pair.
   * - ``write_bound``
     - ``rh_fetch_bank`` at ``lanes`` 2 and 4, ``rh_fetch_granule_port`` at ``lanes`` 8, concurrent assertions
     - A write granule read presented in cycle t is granted in cycle t at ``lanes`` 2 and 4, and by cycle t + 3 x ``lanes`` - 1 at ``lanes`` 8.
   * - ``suffix_port_progress``
     - ``make test-top``, default build, directed
     - 32 runs of 48-byte records whose 40-byte keys tie through word 3, laid out so that the engines' word reads and ``rh_write``'s granule reads fall on the same bank pairs, with AWREADY and WREADY low 70 % of the time and then released. The output must be exact, both assertions must hold, and the case must end within its cycle watchdog.
   * - ``granule_map``
     - ``make test-fetch`` (``fetch_f8_l2_granule_map``, ``fetch_f8_l4_granule_map``), directed
     - Blocks of 16-, 32- and 48-byte records from one run at every start granule and from two alternating runs, read at full rate. Every write read must be granted in its first cycle at ``lanes`` 2 and 4.
   * - ``port_priority``
     - ``make test-fetch`` (``fetch_f8_l4_port_priority``), directed
     - All 32 engine ports present reads on the banks that the write ports read, every cycle. Every write read must be granted in its first cycle, and every engine read must be granted once the write reads stop.

Node input store
----------------

Each input of a merge node keeps its input queue and, behind it, a staging store that replaces the shifted staging. The store holds ``s`` = 2 x ``w`` + ``lanes`` - 1 records (27 at the default) in 7 rows of ``lanes`` banks, and the record with index r sits in bank r mod ``lanes``. A block taken from the queue is written in place into one row, lane i into bank i, and no record moves after that. The window, the request handles and the ranks are read and written through pointers. The queue keeps its depth of ``Reserve`` + 1 blocks, because it still covers the round trip to the child, and ``count``, ``settled``, ``ended``, the ranks, the request rules and the replies keep the meaning that they have under Node side in the architecture manual. The order of the records at the node's output is therefore the same, although a record may leave in another cycle.

.. list-table::
   :header-rows: 1

   * - Register
     - Width at the default
     - Meaning
   * - head row, head lane
     - 7 and 4, one-hot
     - Place of the first staged record.
   * - head row selects
     - 4 x 7, one-hot
     - For each bank, the row that holds its window record: the head row for banks at or above the head lane, the next row for the others.
   * - settle row, settle lane, settle row selects
     - 7, 4 and 4 x 7, one-hot
     - The same for the first unsettled record, which is always head + ``settled``.
   * - tail row
     - 7, one-hot
     - Row of the next block.

The tail is always at the start of a row, because every block is ``lanes`` records and a group closes only with ``count`` = 0. Pointers are one-hot, so a wrap from row 6 to row 0 is a rotate and needs no compare. Every decision uses ``count`` and ``settled`` as before and never a difference of pointers.

Operations
~~~~~~~~~~

All four can happen in the same cycle, and none of them moves stored data.

.. list-table::
   :header-rows: 1

   * - Operation
     - Condition
     - Action
   * - append
     - The queue head is a live block, not an end marker, ``ended`` is clear and ``count`` <= ``s`` - ``lanes``.
     - The block is written into the tail row, which then advances by one. ``count`` grows by ``lanes``.
   * - step
     - As under Node side.
     - The head lane advances by k, with the carry into the head row, and the head row selects are set for the new head. ``count`` and ``settled`` change as before. The settle pointer moves with the head only when k exceeds ``settled``, which needs no request outstanding.
   * - reply
     - As under Node side (apply).
     - Item j < ``settled_a`` (or ``settled_b``) writes ``next`` + its rank into the rank store at bank (settle lane + j) mod ``lanes``, in the row j div ``lanes`` after that bank's settle row select. The settle pointer then advances by the settled count.
   * - request
     - As under Node side.
     - Item j of the input is read from the same place as a rank write of item j, so each bank serves three handle reads (pad, run, sequence) at its settle row select and the two rows after it. Items at or past ``count`` - ``settled`` are invalid, as before.

The window read is the only wide read. Each bank reads one record and its rank, 86 bits, from its head row select through a 7:1 AND-OR, and window lane i takes bank (head lane + i) mod ``lanes``. A window lane past ``count`` shows a stale entry, which the compare key already marks as beyond the held records.

Select loop
~~~~~~~~~~~

The loop runs from the head registers through the window read, the compare keys, one rank of ``lanes`` compares of the 76-bit keys and the priority encode of k, to the pointer add that sets the next head lane, head row and head row selects. The pointer add replaces the window shift. ``count`` and ``consumed`` are in the loop as before.

The node with shifted stagings had +469 ps flop to flop at the slow corner (``make syn-unit-synth-rh_mtree_node``). Its loop ended with the shift of 27 records by k, three mux levels whose k select drove 27 x 86 pins per level and window through a buffer tree about six levels deep. The new loop ends with a rotate of the one-hot head lane by k, the carry into the one-hot head row and the per-bank row select, about five levels that drive 40 flops. It begins with the window read: a buffer tree of about three levels from each row select to its 86 gate inputs, a 7:1 AND-OR of three levels and a 4:1 rotate of two levels. Counting a 32-bit add (1.1 ns) as about 32 levels, or 35 ps a level, the loop grows by about six levels or 0.2 ns and keeps about +0.25 ns. The node as built keeps +171.7 ps flop to flop (``make syn-unit-synth-rh_mtree_node`` on e156f43), so the fallback was not needed. It would make the window a register of ``lanes`` records loaded by k from the 2 x ``lanes`` records at the head, which the same banked read gives one row further on, and end the loop in a (``lanes`` + 1):1 select over 2 x ``lanes`` records, at about 2,600 more cells per input.

Hazards
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Rule
   * - Append and step in one cycle
     - The append needs ``count`` <= ``s`` - ``lanes``, so at most six rows hold staged records and the tail row is free. The window reads the old contents, ``count`` becomes ``count`` + ``lanes`` - k, and the new records are read from the next cycle, as the shifted staging gives them. With ``count`` = 0 the head is the tail row, and no step is taken in that cycle, because the window is not full.
   * - Rank write for records being taken
     - With a request outstanding a step takes only settled records, which lie below the settle pointer, and a reply writes from the settle pointer onwards, so the two never meet. A step in the cycle of a reply uses the old ranks and ``settled``. A step that takes past ``settled`` has no request outstanding, so no reply is applied in that cycle.
   * - Pointer wrap
     - The rows form a ring of 7. An append needs ``count`` <= ``s`` - ``lanes``, so the tail never lands on a row that holds staged records. Ranks wrap modulo 2^``RankW``, and the compare uses the rank minus ``consumed`` as before.
   * - Kill during a tie request
     - A dead group clears ``count``, ``settled`` and ``ended`` as before and sets the head and the settle pointer to the tail, without clearing the store. Rank writes are enabled only by an applied reply, which needs a live group and a matching slot and tag, so a late reply writes nothing. The queue drops the slot's blocks at its head as before.
   * - End marker among the staged records
     - This cannot happen. An end marker is taken from the queue head into ``ended`` and is never written into the store, and no block behind it is appended until the group closes. The store therefore holds one group, and a request never reaches past the marker. An assertion checks that no append happens while ``ended`` is set.

Sizes
~~~~~

The store has 7 rows at every ``lanes``, because ``s`` = 7 x ``lanes`` - 1. Rows of the queue and the store are written through a clock gate each, so their flops need no hold path. The rank store is written record by record and keeps its hold path. The PDK's clock-gate cells are on the platform's dont-use list (``ICG*``), which keeps synthesis and the resizer from choosing them but keeps an instance, so the wrapper instantiates ``ICGx1_ASAP7_75t_R`` in the macro build and the flow configuration stays as it is. As built, the wrapper is ``rh_gated_reg``, a register of a parameter type with an enable that holds the gate together with the flops it drives. Outside the macro build it is an enable flop rather than a latch and an AND, so no simulation or proof has a gated clock. The cell models of the gate-level checks model the integrated clock gate from its state table, so a netlist with clock gates can be simulated. The queue is ``rh_fifo`` with ``GatedEntries`` set (``rh_fifo_gated``), which writes each entry through ``rh_gated_reg`` and shares the pointer and count logic of the plain FIFO.

.. list-table::
   :header-rows: 1

   * - Store, per input
     - ``lanes`` 2
     - ``lanes`` 4 (default)
     - ``lanes`` 8
     - Kind
   * - input queue
     - 5 x 163
     - 6 x 323
     - 7 x 643
     - flops, one clock gate per entry
   * - staging records
     - 14 x 80 (7 rows of 2)
     - 28 x 80 (7 rows of 4)
     - 56 x 80 (7 rows of 8)
     - flops, one clock gate per row
   * - staging ranks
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

At the default an input stores 4,346 bits against 4,260 in the node with shifted stagings (6 x 323 + 27 x 86), because the store has one record more than ``s``.

Cell estimates
--------------

The estimates count flops, comparators and multiplexer inputs and price them at rates taken from earlier synthesis of this design at the default:

.. list-table::
   :header-rows: 1

   * - Rate
     - Value
     - Source
   * - stored bit with a hold path
     - 3.78 cells
     - a node input queue, 1,938 flops in 9,590 cells less its 2,268 read-mux cells (``make syn-unit-synth-rh_mtree_node``)
   * - stored bit in a gated row
     - 1.75 cells
     - the same queue without its 3,884 hold gates
   * - input of a binary-addressed mux
     - 1.17 cells
     - the same queue's read mux, 2,268 cells for 1,938 bits of 6:1
   * - input of a one-hot AND-OR select
     - 0.755 cells
     - one row-port select of ``rh_fetch`` (64 sources of 512 bits, registered), 24,739 cells, mapped by hand with Yosys and ABC and not by a make target
   * - 64-bit pair compare with its flags and run id compare
     - 228 cells
     - the cross compare arrays of ``rh_tiebreak``, 131,280 cells for 576 pairs (``make syn-unit-synth-rh_tiebreak``)
   * - 32-bit pair compare with its flags and run id compare
     - 128 cells
     - the above with the 200 cells of the 64-bit compare halved and the 28 cells of flags and run id kept

None of the new figures is a synthesis result.

``rh_tiebreak``
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Part
     - Count
     - Cells
   * - compare arrays
     - 4 x 144 pairs x 128
     - 73,728
   * - array operand selects
     - 4 x 24 operands x 32 bits x 4 inputs (two contexts, two halves) x 1.17
     - 14,377
   * - end prefix compares
     - 4 x 3 equality compares of 64 bits x 90
     - 1,080
   * - co-ranks, positions, settled counts
     - 4 x (24 popcounts of 12 bits, 24 position adds, settled logic)
     - 6,000
   * - reply registers
     - 4 x 167 bits x 3.78
     - 2,525
   * - request intake
     - 31 requests x 404 bits x 0.755, and the level arbiter
     - 10,956
   * - slot word registers
     - 8 x 28 x 64 bits x 1.75
     - 25,088
   * - request registers
     - 8 x 404 bits x 1.75
     - 5,656
   * - pair flags
     - 8 x 144 x 2 bits x 3.78
     - 8,709
   * - slot pending flags
     - 224 bits x 3.78
     - 847
   * - end item handle selects
     - 8 x 2 x 12:1 x 15 bits x 1.17
     - 3,370
   * - port picks, addresses and return tags
     - 32 x 300
     - 9,600
   * - context control, kill and quiet
     - 8 x 300 + 1,000
     - 3,400
   * - end word selects into the end compares
     - 4 x 4 words x 64 bits x 2 contexts x 1.17
     - 2,396
   * - byte masks of the last word
     - 4 x 24 operands x 32 bits
     - 3,072
   * - read-needed terms of the pair flags
     - 8 x 24 items, a 12-input OR each
     - 768
   * - slot clock gates and their enables
     - 224 x 5
     - 1,120
   * - second word registers of the root context and their array inputs
     - 28 x 64 bits x 1.75, and 24 x 32 bits x 2 inputs x 1.17
     - 4,933
   * - total
     - about 23,100 flops
     - 177,625

The estimate is about 178,000 cells against the target of 200,000, 11 % under it. The split of the 228 cells of a pair between the compare and its flags is not measured. A generic count of a 64-bit less-than and equality (337 cells) scaled by 0.376 gives only 127 cells for the compare, and then a 32-bit pair takes 63 + 101 = 164 cells, the arrays 94,464, and the unit about 198,000 cells, 1 % under the target. The 638,414 cells of the row-port engines came mostly from keeping 40 key bytes per item in flops (371,613) and from 64-bit arrays (131,280). If the clock-gate cell cannot be used, the slot and request registers take 3.78 cells a bit, and the unit grows by about 39,300 cells, to about 217,000 or, with the larger pair, about 238,000, over the target.

As built, several parts sit elsewhere than the table assumes, so that they are not repeated in every context or slot. The words leave each context unmasked. Each engine selects its 24 operands of 32 bits by one AND-OR over the context, the word register and the half, and the byte enables of that select carry the mask of the last word, so the masking is done in four engines instead of eight contexts, and the register select of the root context needs no multiplexer of its own. The run order of every cross pair is formed at the request intake, by one array of run id compares for the root and one for the other seven contexts, and is loaded into the pair's less flag, which a word compare overwrites only when it decides the pair. The engines read the flags as they are and have no run id compare. Each slot offers its granule and word index, and a word port adds them only for the read that it writes, which takes 32 address adds instead of 224. The read order of the contexts by level is formed once for all ports, a request of another node is taken by an AND-OR over the one-hot grant, and the reply register holds positions of 5 bits behind a clock gate. ``make syn-unit-synth-rh_tiebreak`` gives 151,045 cells with 272 clock gates on 5327042 (Synthesis and layout, Units).

``rh_fetch``
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Part
     - Count
     - Cells
   * - word and granule paths
     - Word grant path, Bank logic and cell estimate
     - about 295,000
   * - output stages, leaf state, leaf output, decode, scheduler and top
     - the split below without its bank grants
     - about 451,000
   * - total
     -
     - about 746,000

The unit comes to about 746,000 cells against 350,000, so it meets the target only if the leaf state, the output stages, the decode and the scheduler together come to about 55,000 cells. The target is missed by this estimate, and it depends on the word banks and their selects as much as on the leaves. As built before this change, ``make syn-unit-synth-rh_fetch`` gave 1,095,861 cells on 2c39ec7, of which ``rh_fetch_bank`` (word banks, bank grants, leaf word outputs and granule selects) took 513,301 (Synthesis and layout, Units). The earlier estimate of about 695,000 counted the granule select at one level, left out the beat writes and priced the bank grants at 850 cells a leaf.

The split of the rest comes from a generic count (Yosys ``synth`` run by hand, not by a make target) of ``rh_fetch`` at ``fan_in`` 8 and ``lanes`` 4 with the arrays left out, with the per-leaf parts scaled to 32 leaves. Flops are priced at 3.78 cells a bit and the other generic cells at 0.376, the ratio of the hand-mapped to the generic count of one row select (24,739 to 65,720). It accounted for about 508,000 of the 612,000 cells that the earlier estimate left for the rest of the unit.

.. list-table::
   :header-rows: 1

   * - Part, per leaf
     - Generic cells
     - Flops
     - Cells at the default, 32 leaves
   * - output stage (``rh_fifo`` of 4 blocks of 321 bits)
     - 2,286
     - 1,292
     - about 168,000
   * - run, issue and receive state (``rh_fetch_leaf``), beat register included
     - 4,390
     - 1,291
     - about 193,000
   * - leaf output (``rh_fetch_leaf_output``)
     - 952
     - 364
     - about 51,000
   * - bank grants (``rh_fetch_bank``)
     - 4,681
     - 0
     - about 56,000
   * - decode (``rh_fetch_decode``)
     - 2,713
     - 0
     - about 33,000
   * - scheduler and top, whole unit, counted at ``fan_in`` 8
     - 7,222
     - 1,077
     - about 6,000

The output stages are the largest part left. Written through a clock gate per block, as the node rows are, they would take 1.75 cells a bit and save about 84,000 cells, which brings the unit to about 611,000. The target needs a rework of the leaf state and output stages, which is not part of this design and is described under Leaf output stages.

Macro bits of ``rh_fetch`` at the default:

.. list-table::
   :header-rows: 1

   * - Array
     - Instances
     - Width x depth
     - Macro
     - Macro bits
     - Bits kept
   * - stream buffer word banks
     - 256
     - 64 x 64
     - ``fakeregfile_64x64``, 1 x 1
     - 1,048,576
     - 1,048,576
   * - leaf record queues
     - 128
     - 73 x 64
     - ``fakeregfile_32x46``, 2 x 2
     - 753,664
     - 598,016
   * - total
     - 384
     -
     - 768 macros
     - 1,802,240
     - 1,646,592

Queues of 68 rows, with a spare row for the partial last row of each of the four run entries, had taken 3 x 2 tiles and brought the unit to 2,179,072 macro bits for 1,683,968, 1.29 times. Storage at the default below gives the reason that 64 rows are enough.

``rh_mtree_node``
~~~~~~~~~~~~~~~~~

Before the rework, ``make syn-unit-synth-rh_mtree_node`` gave at the default, per module of the kept hierarchy, 95,488 cells, of which each input window has 28,615 and 28,845, each queue 9,590 and 9,588, the network 12,598, the select 1,109 and the node's own logic 5,143.

.. list-table::
   :header-rows: 1

   * - Component (both inputs)
     - Arithmetic
     - Cells
   * - input queues, gated entries
     - 2 x (1,938 x 1.75 + 2,268)
     - 11,319
   * - staging records, gated rows
     - 2 x 2,240 bits x 1.75
     - 7,840
   * - staging ranks
     - 2 x 168 bits x 3.78
     - 1,270
   * - window reads
     - 2 x (4 banks x 7 x 86 + 4 lanes x 4 x 86) inputs x 0.755
     - 5,714
   * - request handle reads
     - 2 x (4 x 3 x 7 x 16 + 12 x 4 x 16) inputs x 0.755
     - 3,189
   * - rank writes
     - 2 x (12 x 4 x 6 + 28 x 3 x 6) inputs x 0.755
     - 1,196
   * - pointers and staging control
     - about 1,000 per input
     - 2,000
   * - network with 97-bit lanes
     - 12,598 scaled, see below
     - 8,980
   * - select
     - measured
     - 1,109
   * - node logic, request register gated
     - 5,143 measured, less 404 x (3.78 - 1.75) for the request register
     - 4,323
   * - total
     -
     - 46,940

The estimate is about 47,000 cells against the target of 50,000, 6 % under it. Removing the shifts alone would leave the node near 74,000 cells, because the 8,692 stored bits of the two inputs cost 3.78 cells each with a hold path. Three further steps bring it under the target:

- Gated rows and queue entries take the stored bits to 1.75 cells each.
- The network carries the 76-bit key and the 80-bit record of every lane, 156 bits. If the key always contains the prefix, with the relative rank in its own 6-bit field above it and the prefix forced to zero for pads and records beyond the window, the record can be rebuilt from the key, its run id and its sequence, 97 bits a lane, and a pad then leaves with a zero prefix. The network then takes about 8,980 cells instead of 12,598 (flops, swap logic and buffers scaled by 97 / 156, its nine comparators by 82 / 76).
- The window, handle and rank selects are one-hot AND-OR selects driven by the one-hot pointers, so they are priced at 0.755 cells an input rather than the 1.17 of the queue's binary-addressed mux.

The store as built (``rh_mtree_window``, with its rows, the queue entries and the request register behind ``rh_gated_reg``) synthesizes to 48,884 cells with 12,504 flops and 28 clock gates (``make syn-unit-synth-rh_mtree_node``), with the network still at 156 bits a lane (12,598 cells), so the narrowed network is not needed for the target. ``rh_gated_reg`` holds the gate and its flops together and is an enable flop outside the macro build, so the RTL simulation and the proofs have no gated clock.

Without the clock gate the node comes to about 65,000 cells and misses by 30 %. The remaining step would then be to let the queue and the staging share one store of 8 rows of ``lanes`` records, with room while at most 3 blocks are held, which stores 2,560 bits per input instead of 4,178 and saved about 8,600 cells in the estimate with gated rows. It keeps ``Reserve`` blocks of space for the round trip but no longer keeps a full queue behind a full staging, so it needs the tied rates of ``make test-mtree`` and ``make measure`` before it can be adopted.

Leaf output stages
------------------

Each leaf presents its blocks to its leaf node straight from the read data of its record queue. The queue of every lane sits in ``rh_ram_1r1w``, whose read data is registered, in the register-file macro (``fakeregfile_32x46`` at the default and at ``lanes`` 2) and in the flop branch (``lanes`` 8, 73 x 32 bits per lane) alike. The leaf reads a row in the cycle before its block appears at the output, and it reads the row again in every cycle in which the node refuses the block, because a register file need not keep its read data in a cycle without a read (the platform's model of the macro loses it). The ``rh_fifo`` of four blocks of 321 bits that held each block a second time in flops is removed, and with it the slot tags and dead flags beside it.

The round trip that the stage covered is short. ``leaf_ready_o`` of ``rh_mtree`` is the ready of the leaf node's input queue (``rh_fifo`` of ``Reserve`` + 1 blocks, 6 at the default, inside ``rh_mtree_window``), and that ready is a flop, set when the queue will not be full in the next cycle. The leaf therefore knows at the start of a cycle whether the block on its output leaves, and the queue read latency is one cycle, so the only block between the queue and the node is the one on the output. The node's input queue is the elasticity between the leaf and the merge network, as it is for every inner node.

Beside the macros the leaf keeps the control of the block on its output in flops. All of them are reset.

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

The records on the output are formed as before. Lane l carries the pad flag, the leaf index as run id, and the prefix and sequence of the queue's read data of lane l, with prefix and sequence forced to zero for a pad. An end marker carries all-zero records. These are the values that the stage held, so the output carries the same blocks in the same order.

Operation
~~~~~~~~~

Every cycle the leaf works out whether its output is free and then takes at most one of three actions for the run entry at its output pointer.

.. list-table::
   :header-rows: 1

   * - Term
     - Condition
   * - leaves
     - ``block_valid_q`` and either ``leaf_ready_i`` or the block's slot is killed (``killed_q``)
   * - stays
     - ``block_valid_q`` and the block does not leave
   * - free
     - ``block_valid_q`` is clear, or the block leaves
   * - read
     - free, the entry is valid, not dead and not empty, the run has rows left (not closed at ``rq_end``), and the read pointer has not reached the committed row
   * - end push
     - free, the entry is valid and not dead, and it is empty or closed with every row read
   * - skip
     - the entry is dead and closed, unchanged from before and independent of the output

.. list-table::
   :header-rows: 1

   * - Action
     - Queue read
     - Output registers
   * - read
     - all lanes at the read pointer, which then advances
     - ``block_valid_q`` set, ``block_end_q`` cleared, ``block_slot_q`` from the entry, ``block_pad_q`` from the pad rule (lanes at or above ``end_lane`` in the row before ``rq_end`` when ``end_lane`` is not zero), ``block_row_q`` from the read pointer
   * - end push
     - none
     - ``block_valid_q`` and ``block_end_q`` set, ``block_slot_q`` from the entry, ``block_pad_q`` cleared. The output pointer of the run ring advances.
   * - data block stays
     - all lanes at ``block_row_q``
     - unchanged
   * - block leaves, nothing loaded
     - none
     - ``block_valid_q`` cleared

A read and an end push never meet in one cycle, because one needs rows left and the other none. The output therefore holds at most one block, and a block of a live slot never changes while it is refused. The read address is ``block_row_q`` while a data block stays and the read pointer otherwise, so ``leaf_ready_i`` reaches the read address and enables of the queue through a few gates.

A block of a killed slot leaves in the first cycle in which ``killed_q`` shows its slot, without being offered, so it needs no dead mark that outlives the kill. A run entry is dead from that cycle as well, so no further row of it is read. The entry at the output pointer is always the run of the block on the output, because an end marker is pushed only once the last row of its run has left the output. The output holds the slot of its block while ``block_valid_q`` is set and the slot is not killed. ``starved_o`` uses an empty output in place of an empty stage and no read pending: the leaf is starved when the read pointer is at the committed row of the receive side, no block is on the output and no burst is in flight.

The latency from a committed row to the output drops by one cycle (read in cycle t and on the output in t + 1, where the stage pushed in t + 1 and offered in t + 2), and an end marker no longer waits a cycle behind the last read of its run. The record queue and its bound are unchanged. The row on the output is never written while its block is there. None of its records has reached ``rh_write``, so its first beat is still in the stream buffer, and the unread rows, the row on the output and the row being filled start in distinct beats of the buffer, at most ``Rows`` of them. An assertion in ``rh_fetch_leaf_output`` checks that no queue write reaches the row of a data block on the output, besides the overrun assertion of ``rh_fetch_leaf``.

Cases
~~~~~

The cases below are at the default, with rows r, r + 1 and so on of one live run. Each table row gives the block on the output during one clock cycle and the action taken in that cycle.

The node refuses. Its input queue fills in cycle 2 and takes a block again in cycle 5.

.. list-table::
   :header-rows: 1

   * - Cycle
     - ``leaf_ready_i``
     - Output
     - Action
   * - 0
     - 1
     - empty
     - read r
   * - 1
     - 1
     - r, leaves
     - read r + 1
   * - 2
     - 0
     - r + 1
     - read r + 1 again
   * - 3, 4
     - 0
     - r + 1
     - read r + 1 again
   * - 5
     - 1
     - r + 1, leaves
     - read r + 2
   * - 6
     - 1
     - r + 2, leaves
     - read r + 3

A kill of the slot with a block on the output. The block of row r of slot s is refused in cycles 1 and 2, and ``killing_i`` shows s in cycle 2.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Output
     - Action
   * - 1
     - r of s, refused
     - read r again, the output holds s
   * - 2
     - r of s, refused
     - read r again, ``killing_i[s]`` rises
   * - 3
     - r of s, ``killed_q[s]`` set, ``leaf_valid_o`` low
     - The block leaves unoffered and the output no longer holds s. The entry at the output pointer is the run of s and is dead, so nothing is read or pushed. Once the run is closed it is skipped, and the read pointer moves to its ``rq_end``.
   * - 4 or later
     - empty
     - The next run's rows and end marker follow as usual.

A run end. A run of ten 16-byte records is in rows r, r + 1 and r + 2 and is closed with ``rq_end`` = r + 3 and ``end_lane`` = 2. The node takes a block every cycle.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Output
     - Action
   * - 0
     - previous block, leaves
     - read r
   * - 1
     - r
     - read r + 1
   * - 2
     - r + 1
     - read r + 2 with lanes 2 and 3 as pads
   * - 3
     - r + 2, two records and two pads
     - end push with the run's slot, the output pointer moves to the next run
   * - 4
     - end marker
     - read the next run's first row if it is committed (``block_end_q`` cleared, slot of the next run), or its end push if it is empty

The queue runs empty. The beat that completes row r + 1 is in the shared beat register in cycle 2, while row r is on the output.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Output
     - Action
   * - 1
     - r, leaves
     - none, the read pointer is at the committed row r + 1
   * - 2
     - empty, ``leaf_valid_o`` low
     - none. The beat is decoded, and its queue writes and the committed row are registered.
   * - 3
     - empty
     - none. Row r + 1 is written into the queue at the end of the cycle.
   * - 4
     - empty
     - The committed row is r + 2, so r + 1 is read.
   * - 5
     - r + 1
     - as usual

The commit register and the queue write register have the same delay, so a row is read at the earliest in the cycle after it is written, as before. ``starved_o`` stays low in this case. In cycle 2 the beat's burst is still counted in flight, and from cycle 3 the committed row of the receive side is r + 2.

Leaf state and decode
~~~~~~~~~~~~~~~~~~~~~

The rest of the leaf keeps its function at every port of ``rh_fetch``, with less stored and less repeated.

.. list-table::
   :header-rows: 1

   * - Part
     - Before
     - Now
   * - descriptor queue
     - two entries of the full descriptor, compacted by a shift
     - two entries written in place through ``rh_gated_reg``, the older one leading, with the record count replaced by its tail (below)
   * - run entries
     - every field in flops with a hold path
     - slot, group, record size, count tail and empty flag written at the start of the run, and ``end_seq``, ``end_lane`` and ``rq_end`` written at its close, each group through ``rh_gated_reg``
   * - end of a run on the receive side
     - a 32-bit count of remaining records per run entry and in the receive state
     - the last beat of the run's last burst (``beat_last``, ``issued_all`` and one burst in flight), and the count's tail, which gives the granules of that beat that the run fills
   * - beat decode
     - one ``rh_fetch_decode`` per leaf
     - one ``rh_fetch_decode`` in ``rh_fetch``, fed with the receive state of the leaf that owns the beat
   * - record queue write register
     - one per leaf, 320 bits at the default
     - one in ``rh_fetch`` for every leaf, with the leaf's write enables decoded from the leaf index of the beat

A run starts at the first granule of a beat, and its beat count is the length of its records rounded up to beats, so the run fills its last beat up to (count x granules per record) mod ``lanes`` granules, or entirely when that is zero. The issue of a burst is applied in the cycle after it, before any of its beats can arrive, so the last burst is counted and marked when its last beat is decoded. A simulation check in ``rh_fetch_leaf`` keeps the descriptor's count and compares it with the records taken when the run closes. Only one leaf takes a beat in any cycle, so one decode serves all leaves. The leaf sends its receive state, the shared decode selects the state of the beat's leaf, and the result goes back to every leaf, which applies it only for its own beat. The queue writes go through the shared register to every leaf's queue, with the write enables of the beat's leaf only.

Cell estimate
~~~~~~~~~~~~~

The split below comes from a Yosys ``synth`` of ``rh_fetch`` at ``fan_in`` 8 and ``lanes`` 4 with the first leaf as top, ``rh_fetch_bank``, ``rh_ram_1r1w`` and the clock gate black-boxed, mapped with ``dfflibmap`` and ``abc`` onto the ASAP7 RVT slow-corner libraries. It was run by hand and not by a make target. A leaf does not depend on ``fan_in``, so the leaf counts hold at the default. The shared decode and write register are the difference between two such counts of ``rh_fetch`` itself at the default, with the leaves, ports, scheduler and banks black-boxed (5,791 cells before, 8,331 after).

.. list-table::
   :header-rows: 1

   * - Part
     - Cells on 96837a4, per leaf
     - Cells now, per leaf
     - At the default, before
     - At the default, now
   * - output stage (``rh_fifo``)
     - 5,508
     - 0
     - 176,256
     - 0
   * - leaf output (``rh_fetch_leaf_output``)
     - 917
     - 486
     - 29,344
     - 15,552
   * - run, issue and receive state (``rh_fetch_leaf`` with its clock-gated entries)
     - 3,985
     - 2,594
     - 127,520
     - 83,008
   * - decode (``rh_fetch_decode``)
     - 1,039
     - 0
     - 33,248
     - 0
   * - shared decode, state select and queue write register
     -
     -
     - 0
     - 2,540
   * - total
     - 11,449
     - 3,080
     - 366,368
     - 101,100

The same count with ``fan_in`` 32 gives 11,435 cells and 2,421 flops a leaf before and 3,100 cells, 586 flops and 10 clock gates now, the difference from the table being that of two runs of ``abc``. The leaves without their banks come to about 101,000 cells, about 265,000 fewer than before. From the 1,095,861 cells that ``make syn-unit-synth-rh_fetch`` gave on 2c39ec7, the unit would come to about 831,000 cells, still about 481,000 over the target of 350,000. ``rh_fetch_bank`` alone had 513,301 cells on 2c39ec7, so the target now depends on the word banks and the word and granule ports. These figures are estimates until ``make syn-unit-synth-rh_fetch`` runs on the new RTL.

The read data of the queue reaches the unit's output after the macro's clock-to-output delay (218 ps in the ``fakeregfile_32x46`` Liberty model), the select of the depth tile in ``rh_ram_1r1w`` and the zero gating, against 1,700 ps (the 2,500 ps period less the 750 ps output delay and the 50 ps uncertainty of the unit constraints). ``leaf_ready_i`` reaches the queue read enables and addresses (50 ps setup), the read pointer and the output pointer of the ring through a few gates after its 750 ps input delay. The longest new path runs from a leaf's ring pointers through its receive state, the ``fan_in``:1 state select and the shared decode to the receive registers of every leaf. A run by hand at ``fan_in`` 8 and ``lanes`` 4 (Yosys with the flow's ``abc_speed.script`` onto the RVT slow-corner libraries, then OpenSTA with the unit constraints, the banks, ports and scheduler black-boxed) puts that path first among the flop-to-flop paths, at 1,534 ps with 881.5 ps of slack. The same run gives 1,397.0 ps of slack from the queue's read data to ``leaf_recs_o`` and 1,028.1 ps from ``leaf_ready_i`` to the queue's read ports. At ``fan_in`` 32 the state select has two more levels and the decode drives four times the loads, and the same run gives that path 2,195 ps with 221.3 ps of slack, 1,395.9 ps of slack to ``leaf_recs_o`` and 1,021.8 ps from ``leaf_ready_i``. The path spans all 32 leaves, so it will lose part of its margin to wires after placement. ``make syn-unit-synth-rh_fetch`` is its check before placement.

Rates and tests
~~~~~~~~~~~~~~~

The leaf output, the shared decode and the end of a run on its last beat were measured on afcc37c, whose RTL is that of the leaf as described here.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Before (README)
     - afcc37c
   * - use case 1, records per cycle at the root (``uc1_survey_resort_rate``)
     - at least 3.6
     - 3.91
     - 3.9110
   * - use case 2, records per cycle at the root (``uc2_long_keys_rate``)
     - at least 1.0
     - 1.62
     - 1.6219
   * - use case 2 with the second suffix word deciding, with 40-byte keys, with ties in groups of four
     -
     - 1.32, 1.29, 0.95
     - 1.3246, 1.2930, 0.9517
   * - use case 3, idle write cycles with the second job's runs ready (``uc3_changeover_ready``)
     - at most 256
     - 0, and 0 on 96837a4
     - 74

All figures are from ``make measure``, which passed 8 cases with its 2 known issues (``uc3_changeover_idle`` and ``uc3_changeover_generating``). The figure for 96837a4 comes from ``uc3_changeover_ready`` alone, run by ``dv/tests/rh_run.py`` on a default build of that commit. The idle write cycles at a changeover with the second job's runs ready thus rose from 0 to 74, within the target. Each leaf now holds one block of the second job behind its end marker where the output stage held up to four, which may be the cause, but it has not been traced. ``make test-top`` passed 29 cases at the default build and 30 at the small build, and ``make test-fetch`` passed 17 of 17 on b85a109.

Storage at the default
----------------------

.. list-table::
   :header-rows: 1

   * - Store
     - Unit
     - Bits
     - Where
   * - stream buffer word banks
     - ``rh_fetch``
     - 32 x 8 x 4,096 = 1,048,576
     - 256 ``fakeregfile_64x64``
   * - leaf record queues
     - ``rh_fetch``
     - 128 x 73 x 64 = 598,016
     - 512 ``fakeregfile_32x46``
   * - shared beat register
     - ``rh_fetch``
     - 512 and its leaf select
     - flops
   * - engine port picks
     - ``rh_fetch``
     - 32 x 32 leaf picks, 128 x 8 column picks, 32 x 64 data
     - flops
   * - engine request buffers
     - ``rh_fetch``
     - 32 x 3 x 26 = 2,496
     - flops
   * - slot word registers
     - ``rh_tiebreak``
     - 8 x 28 x 64 = 14,336, and 24 x 64 = 1,536 for the second words of the root context's items
     - flops, one clock gate per slot and register
   * - request registers
     - ``rh_tiebreak``
     - 8 x 404 = 3,232
     - flops, one clock gate per context
   * - pair flags
     - ``rh_tiebreak``
     - 8 x 144 x 2 = 2,304
     - flops
   * - reply registers
     - ``rh_tiebreak``
     - 4 x 143 = 572
     - flops, one clock gate per register
   * - node input queues
     - ``rh_mtree_node``
     - 2 x 1,938 = 3,876
     - flops, one clock gate per entry
   * - node staging and ranks
     - ``rh_mtree_node``
     - 2 x (2,240 + 168) = 4,816
     - flops, one clock gate per row for the records
   * - node request register
     - ``rh_mtree_node``
     - 404
     - flops, one clock gate
   * - ``rh_write`` beat buffer
     - ``rh_write``
     - 528 x 32 = 16,896
     - 12 ``fakeregfile_32x46``

Every macro array sits behind ``rh_ram_1r1w``. The word banks fit ``fakeregfile_64x64`` exactly, so the 512 ``fakeregfile_128x64`` that held the stream buffers at a quarter of their depth before the rework became 256 ``fakeregfile_64x64`` at full depth. A record queue has as many rows as the stream buffer (64 at the default), because every queue row starts with a record whose first beat is still in the buffer and no two rows start in one beat. Each lane's queue of 73 x 64 bits therefore takes ``fakeregfile_32x46`` at 2 x 2 tiles, and the unit holds 1,802,240 macro bits for the 1,646,592 it keeps, 1.09 times (``make syn-unit-synth-rh_fetch`` on 2c39ec7). An assertion in ``rh_fetch_leaf`` checks that the queue never overruns its unread rows, and the fill case of ``fetch_f32_l4_small_run`` and ``fetch_f64_l8_small_run`` (scenario 1 of ``tb_rh_fetch``, ``make test-fetch``) fills one leaf's queue to that bound.

What the rework changed
-----------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Change
   * - ``rh_tiebreak``
     - New engines, contexts and word ports (``rh_tiebreak_engine``, ``rh_tiebreak_context``, ``rh_tiebreak_port``). The arbiter of requests and the reply path were kept.
   * - ``rh_fetch``
     - ``rh_fetch_bank`` holds the word banks, their grants, the leaf word outputs and the granule selects, ``rh_fetch_word_port`` the engine request buffers and ``rh_fetch_granule_port`` the write granule ports. Together they replace ``rh_fetch_row_select``. One beat register replaces the per-leaf copies, and the record queues have 64 rows in place of 68. Leaves, scheduler and group queue were kept.
   * - ``rh_write``
     - Granule reads (``rh_write_read``) in place of row requests. Join, frees, packing, bursts and the check port were kept.
   * - ``rh_mtree_node``
     - The input store, inside ``rh_mtree_window``, in place of the shifted staging. Select, request rules, replies and kills were kept, and the network keeps its 156 bits a lane.
   * - ``rtl/common``
     - ``rh_gated_reg``, the clock-gated register of the node rows and the engine registers, and ``rh_fifo`` with gated entries.
   * - ``make gate``
     - The generated cell models include the integrated clock gate.
   * - ``rh_pkg``
     - The word and granule port types (``rh_word_req_t``, ``rh_word_rsp_t``, ``rh_word_credit_t``, ``rh_word_tag_t``, ``rh_granule_req_t``) and their counts (``RhEngineWordPorts`` = 32, ``RhLeafWordOutputs`` = 4, ``RhLeafWordBanks`` = 8).
   * - ``make test-fetch``, ``make test-write``
     - ``tb_rh_fetch`` drives the word and granule ports and checks them against its port model with the bank map, and its small-run cases fill a record queue to its bound. ``tb_rh_write`` answers granule reads. The directed cases ``granule_map`` and ``port_priority`` were added.
   * - ``make test-mtree``
     - The 8-way trees run ``rh_tiebreak`` against the testbench's model of the word ports. The node cases, the review cases S1, T2 and T3 and the tied rate tests run unchanged. The directed case ``word_port`` checks the root round trip on free banks (``+free_banks``) and the engine-side rules of the ports.
   * - ``make formal``, ``make formal-sva``
     - The node harness and the node checker run on the node with input stores. The tie model is unchanged, since the protocol is.
   * - ``make test-top``, ``make measure``
     - The directed case ``suffix_port_progress`` was added. No other case changed.
   * - ``make syn-unit-synth-*``
     - ``rh_tiebreak``, ``rh_fetch`` and ``rh_mtree_node`` were synthesized again (Synthesis and layout, Units).
   * - mutant table
     - M32, M37, M41 and M42 left the table with their lines, and M16, M17, M19 and M24 followed theirs. Draws over the new files added M45 to M56, and M45 later left with its line.

The request and reply formats, the node rules of the architecture manual, the tie model of the formal harness, the refill scheduler and its proof, ``rh_check``, the kill and quiet rules and the stream-buffer bound were kept.
