.. ============================================================================
.. design_review.rst : findings of the plan reviews and their fixes
.. ============================================================================

=========================
Electra-TM Design Review
=========================

1. Findings
===========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and reviewed a second time by reading the plan
against the requirements. Each finding below was shown by a concrete case.
Severity is high when the case loses, duplicates or reorders a descriptor,
breaks a shaping bound or misses a stated target, and medium when it costs
service that the specification promises. The last column names the test or
run that covers the finding. A test named there that is listed in the
known-issues list of the Electra-TM Verification Plan does not pass yet.

The findings of the first review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - A one-packet queue is picked and then enqueued before the pop. The new length is lost, so its descriptor never leaves, or is counted twice, so an empty queue is popped.
     - High
     - Every admitted length reaches the subscriber level in order. A count of uncached descriptors per queue and one ordered pipeline for appends, refills and picks decide where each length goes.
     - top_dr01_enqueue_pick_race, enq_qd_collide_q4, enq_qd_collide_q1, sch_cache_race
   * - DR-2
     - A two-entry length cache cannot feed one queue picked every slot. About one slot in three is lost.
     - High
     - Eight cached lengths cover the ten cycles from a pick to the first pick of its refilled length, plus one slot. Refill chains in the store keep one read per slot for every queue with reads owed.
     - top_dr02_head_cache_refill, top_consecutive_slots, sch_line_rate, top_refill_latency, sch_refill_latency
   * - DR-3
     - Rotations, mid-list removals, wake-up appends and band moves need three to four list edits per release against two per slot, so edits back up and priority activations wait.
     - High
     - Singly linked lists edited only at a head or tail. A node leaves at the pick that exhausts it. One pick edit and two appends per slot, priority first.
     - top_dr03_list_edit_load
   * - DR-4
     - A subscriber blocked only by headroom stays at the head of its group's only list, so the group stays eligible and the port spends about 12% of its slots on empty turns.
     - High
     - The exhausting pick removes the node, and the parent's band bits follow list emptiness. Port select keeps an alternate candidate without the group of the last pick, which the group check takes when that pick's edit has emptied the group.
     - top_dr04_shaped_alone_in_group, sch_exhaust
   * - DR-5
     - A decision leaves the in-flight table at its release, but its headroom arrives later. A pick in between uses stale headroom and the peak bound is exceeded by one packet.
     - High
     - The in-flight entry stays until the headroom of its own release (tag echoed) has been applied.
     - top_dr05_jumbo_headroom, sch_jumbo
   * - DR-6
     - Buckets are debited when a descriptor enters the output register. Under a 1 ms TREADY stall the node refills and a second frame follows at once, beyond the peak bound.
     - High
     - The release is the dequeue handshake, and every update happens in that cycle.
     - top_dr06_tready_stall, deq_stall_dr06
   * - DR-7
     - An uncorrectable error in a link is followed, so one descriptor ends up in two queues and others are lost.
     - High
     - Pointer errors, the scheduler's cache-tail word included, are fatal: stop, report, recover by reset. The store takes no refill request in the fatal state, so a chain started from a bad copy of the cache-tail word reads nothing. Data errors are only flagged in TUSER. A bucket word is replaced by empty buckets and a configuration word by a closed one, counted and reported.
     - top_dr07_data_error_flag, top_ecc_pointer_fatal, enq_qd_ecc_q4, top_ecc_cache_tail_fatal, top_ecc_tok_tables
   * - DR-8
     - Priority enable is set while class 0 has a packet in normal staging, so the next packet overtakes it through the priority FIFO.
     - High
     - Priority enable, group and port change only on an idle node, otherwise SLVERR.
     - top_dr08_prio_enable_busy, sch_cfg_guard, sch_smoke_table
   * - DR-9
     - Peak and committed wake-ups per release need two insertions and evaluations per slot and level against one, so wake-ups fall behind or nodes are lost.
     - High
     - C is debited only for committed service and a parked P only refills, so wake-up times are exact. Each wheel takes two insertions and two drains per slot. A wake-up computed before a release of its node is dropped or evaluated again, because the token engine notices every release to the wheel of its level in the cycle it reaches the token engine, and a noticed wake-up is withheld in that cycle. A release that leaves a bucket at or above zero cancels the pending entry of that kind, so an entry made by an earlier release cannot wake the node after committed picks made on the newer headroom (Electra-TM Architecture, section 7.1).
     - top_dr09_wheel_parking_load (no committed pick or wake-up below zero is left; its rate figure is missed, see the known issues), whl_cancel_256, whl_notice_256, whl_notice_random_256, tok_directed, whl_sustained_4k, whl_sustained_coarse
   * - DR-10
     - C is charged for excess service, so a node whose excess share exceeds its committed rate stays in the excess band and the split is 50/50 instead of 75/25.
     - High
     - C is debited only on committed tokens, recorded per level in the decision.
     - top_dr10_committed_split, tok_directed
   * - DR-11
     - A quantum floor of one maximum packet gives 110 packets per turn at 64 bytes, a 9% fairness error over 10,000 packets.
     - High
     - The quantum unit is independent of the largest packet (256 bytes or more). A head still without positive deficit moves on with another quantum, spending that decision.
     - top_dr11_small_quantum_fairness, top_fairness, sch_drr_small, sch_drr_mixed
   * - DR-12
     - In 4x25G mode a priority packet for an idle port waits a round-robin turn behind three busy ports twice, 42 cycles against 32.
     - High
     - Priority work first in port select, in the dequeue arbiter and in the list engine.
     - top_dr12_prio_latency_port3, deq_prio_bypass_25g_dr12, deq_prio_bypass_100g_dr12, sch_priority

The findings of the second review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-13
     - With priority credit exhausted and normal credit left, a normal decision reaches a subscriber with priority backlog, and the priority descriptor leaves on a normal credit: lost by FIFO overflow or reordered.
     - High
     - The credited class travels with the decision. A priority decision serves only the strict-priority queue, a normal one only DRR queues, and otherwise the decision is spent.
     - top_dr13_prio_on_normal_credit, sch_credit_class
   * - DR-14
     - Two committed packets in flight: the second release leaves C more negative but sets no wake-up, the first wake-up is early, and the node then stays in the excess band.
     - High
     - A committed insertion is requested at every release that debits C and leaves it negative. The wheel keeps one entry per node and kind and marks it stale instead, and a stale entry is evaluated and re-inserted while C is negative.
     - top_dr14_committed_rewake, whl_stale_256, tok_random_q4
   * - DR-15
     - A node whose committed wake-up drains while it sits behind others in the excess list gets no committed service while a sibling with a large burst keeps the committed list busy.
     - Medium
     - Separate links and membership bits for the committed and excess lists. The wake-up appends the node to the committed list. The excess entry stays, and at the head it is removed only when the node no longer keeps its place (DR-52).
     - top_dr15_committed_return, sch_committed_return
   * - DR-16
     - Seven jumbo frames in normal staging ahead of a conforming subscriber's priority packet make it wait far longer than one jumbo plus 32 cycles.
     - Medium
     - A normal decision is made only while the port's budget 16 cycles ahead, less the debits of its normal decisions in flight, is at or above zero. The credits still bound the staging FIFOs.
     - top_dr16_prio_behind_jumbos
   * - DR-17
     - A rate raised on a parked node takes effect only at the old wake-up time, up to 671 ms later.
     - Medium
     - The token engine refills the buckets to the write cycle at the old rates, caps them at the new bursts and computes the wake-up times from the new reciprocals. The wheel moves the node's pending entries to those times: slot lists are doubly linked, so an entry is unlinked and appended again in four cycles, and an entry in a detached list is relinked or evaluated (Electra-TM Architecture, sections 6 and 7.2). A write and a release of one node are applied in the order they take the token engine's lane.
     - top_dr17_rate_raise_parked, whl_retime_256, whl_stale_4k, tok_directed, formal proof whl_conservation
   * - DR-18
     - The queue-state banks of the subscriber level need about three accesses per slot against two, limiting the block to about 67 Gb/s.
     - High
     - State is split by writer (arrival, pick, refill, headroom) into separate RAMs, each within one read and one write per cycle.
     - top_dr18_class1_bank_budget, sch_line_rate, top_throughput

The descriptor store and the refill path of the head-length cache were later
restructured into two link copies and refill chains, and the new structure
was reviewed in the same way. The findings of that review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-19
     - A queue is refilling when the block is reset. Its append word, read pointer and lengths are RAM, so the first notice after reset meets the old uncached count and starts a chain at a freed cache-tail.
     - High
     - The scheduler's sweep after reset clears the append word, its copy and the read pointer of every queue before the first enqueue is taken. The specification now states it.
     - top_dr19_reset_refilling_queue, top_reset_mid_traffic, dsc_refill_reset_q4
   * - DR-20
     - Two operations of one queue follow in consecutive cycles, the second read in the cycle the first writes. Without a bypass the second sees the old append word, so a length is overwritten and one uncached descriptor is counted twice.
     - High
     - The scheduler's RAMs forward a write to a read of the same cycle, so the second operation sees the first one's word. The specification now states it.
     - top_dr20_refill_answers_back_to_back, dsc_refill_cases_q4, dsc_refill_cases_q1 (answers held behind notices and the hold), sch_drr_large
   * - DR-21
     - A notice is read in the cycle in which a pick of its queue writes the read pointer. Reading the old pointer, it finds the cache full, leaves the pick's room unrequested, and a later notice starts a chain that the stop on free chains does not count.
     - Medium
     - The read-pointer RAM forwards the pick's write, and the chain table is read in the write cycle. A chain starts only for a pick's room, which a checker asserts.
     - top_dr21_notice_in_pick_cycle, dsc_refill_cases_q4, every scheduler test (checker of the cache)
   * - DR-22
     - After reset the scrubber reads data and link words that were never written, such as the link of a queue tail, and reports an uncorrectable error with no fault present.
     - Medium
     - The scrubber reads only words written since reset, and a null link is written into both link copies at allocation. Memory protection is not built yet.
     - None yet

The shadow tables, the statistics unit and the extended memory protection were reviewed from the documents, and the findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-23
     - Two bits flip in the exponent of a subscriber's stored peak rate code, so the shadow word reads as an unlimited rate. The datasheet committed an uncorrectable shadow word as stored, so the next commit of that subscriber lets it run at the port rate.
     - High
     - A commit whose shadow read is uncorrectable writes nothing. The error is counted in ECC table 15, SHD_STATUS.ERROR is set with the node in SHD_ERROR, and the commit counts as applied so the queue moves on. A table read of the word answers ECC_ERROR (result 4) with SLVERR.
     - cfg_shadow_ecc, top_shadow_ecc_commit
   * - DR-24
     - After a clear the group shadow finds an uncorrectable error and later the queue shadow a corrected one. ECC_ADDR of table 15 was taken from the queue RAM first, so it named the corrected queue entry and hid the group entry.
     - Medium
     - Table 15 captures the first error over the three RAMs in time, an uncorrectable one replacing a corrected one, and holds the level in ECC_ADDR bits 29:28.
     - cfg_shadow_capture (both orders, and two corrected errors)
   * - DR-25
     - SHD_COMMIT is written in the first cycle after reset, before the shadow clear has reached the node, so a commit that ran at once would apply the RAM's power-up contents.
     - Medium
     - Commits already entered the table sequencer, which waits for initialization. The datasheet now states that a commit written during initialization is queued and applied after it ends.
     - cfg_commit_init, cfg_commit_init_s256 (shadow RAMs started from random contents)
   * - DR-26
     - A release's handshake and a commit's cut-over fall in the same cycle. One section gave such a release the old codes and another the new ones, and the commit window was defined on internal signals while the split was defined on handshakes.
     - Low
     - One rule is stated in section 5.6 of the datasheet and used in sections 7.4 and 10. A handshake before the cut-over cycle uses the old codes and one at or after it the new codes, and the window and the handshakes are counted in the same cycles.
     - top_shadow_full_traffic, top_shadow_full_traffic_committed, top_shadow_full_traffic_group (the model accepts one cut-over per commit inside the window)
   * - DR-27
     - A second write is accepted while the response of a table command is pending. If it were applied at once, a commit written after the command would be applied before it and answered first.
     - Low
     - The slave accepts one further address and data while a response waits but applies a write only after the previous response was taken. The datasheet states this in section 6.
     - cfg_axi_timing (second write sent while the first response is held), assertion a_write_after_response
   * - DR-28
     - The datasheet pointed to section 5.4.8 for the commit window, which lists only scheduler input timing.
     - Low
     - Both references point to section 5.6, which holds the window signals and the rule.
     - None (document)
   * - DR-29
     - Two dequeue handshakes in consecutive cycles, after a stall of TREADY, would bring two release updates into a counter bank and a token lane within one slot, and a table command of the statistics unit would find no free cycle.
     - Medium
     - The dequeue arbiter presents the next descriptor no earlier than the second cycle after a handshake. The Interface Specification, section 3.3, now states it.
     - top_deq_backpressure_s256_q4, top_deq_backpressure_s2k_q8 (smallest gap seen, 2 cycles)
   * - DR-30
     - A drop whose enqueue handshake is in the cycle of the TBL_CMD handshake reaches the statistics unit up to four cycles later. A command taken before it would leave the drop out of the value returned, against the rule of the Interface Specification, section 10.
     - Medium
     - No change. The design follows the rule at every offset tested.
     - top_sts_clear_offsets, top_sts_clear_offsets_q1 (releases and drops of the node from 8 cycles before to 24 after the command)
   * - DR-31
     - A stage that forwarded the value a read-and-clear returns, rather than the zero it writes, would bring the cleared count back with the next update of the node.
     - Low
     - Every stage holds the value written, and the returned value has a register of its own. The architecture now says so.
     - sts_clear_offsets, top_sts_clear_offsets
   * - DR-32
     - The carry into the high halves and the wrap at 2^64 take seconds of line rate to reach, and the counter tables are read only.
     - Medium
     - The unit testbench preloads counters near the carry and the wrap in the RAM simulation model. The shipped design is unchanged.
     - sts_carry
   * - DR-33
     - The scrubber reads the old head word of an empty queue with a single error, and an enqueue writes that word in the cycle the read data arrive. Loading the correction then would write the old head over the new one.
     - High
     - A correction is not loaded when the owner writes its address in the cycle the read data arrive, and a waiting correction is cancelled by an owner write of its address. The architecture, section 14.2, now states both.
     - ecc_race, ecc_race_wide, ecc_race_macro, top_ecc_head_race, checker of the protected RAM
   * - DR-34
     - A configuration write, or a commit, that raises the rate of a parked node, or restores a node closed by an uncorrectable configuration word, leaves the node parked until its old wake-up time.
     - Medium
     - Fixed with DR-17. The write retimes the node's parked entries from the new rates.
     - top_dr17_rate_raise_parked, top_shadow_rate_change, whl_retime_256
   * - DR-35
     - The append word is decoded, updated and encoded again within one cycle of the cache pipeline, and no timing figure covered that path.
     - Medium
     - The write-back has its own encoder. The synthesis estimate of the scheduler at the default build puts the decoder path to the fatal flag at +59 ps.
     - make synth-one SYNTH_ONE_TOP=etm_sch SYNTH_ONE_BUILD=default
   * - DR-36
     - Under one enqueue and one decision in every slot, as with 40-byte descriptors at line rate, the queue depth RAM has no free read, so its scrubber makes no progress.
     - Medium
     - After 65,530 cycles with a depth read in each, the queue table asks admission for one enqueue gap of four cycles, so the scrubber reads at least once in 65,536 cycles and the write-back takes the cycle after such a read. The pass time (4,294,967,296 cycles at the default build) is stated in the Interface Specification, section 11.2.
     - top_ecc_depth_full_load
   * - DR-37
     - A second node closed by an uncorrectable configuration word in one table cannot be identified from the registers, and a closed node's queues keep taking pool descriptors.
     - Medium
     - Every closed node is listed, eight per level, in CLOSED_COUNT and CLOSED_NODE, and admission drops the descriptors of a listed queue, subscriber or group with the new reason CLOSED until the node's configuration is written or committed (Interface Specification, sections 4 and 11.5). A closing that finds its list full is counted in LOST.
     - cfg_closed, top_ecc_closed_nodes, top_ecc_closed_idle
   * - DR-38
     - An uncorrectable bucket word of a parked node was replaced by empty buckets, which gave back its debt. At 1 Gb/s with a 2,048-byte burst and jumbo frames, 27,648 bytes left in 46,040 cycles against a bound of 25,652.
     - High
     - Both buckets are set to TOKEN_LOWEST (-335,300 bytes, the debits of 20 decisions in flight of the largest packet) and stamped with the operation's time. The worst delay is stated in the Interface Specification, section 11.5.
     - top_ecc_tok_debt, top_ecc_tok_debt_short
   * - DR-39
     - A trusted wheel entry computed before a bucket word was replaced still woke the node in debt with headroom 0.
     - High
     - A table read or refresh that replaces a word retimes the node's entries as a configuration write does.
     - top_ecc_tok_debt
   * - DR-40
     - Class 1 finds a corrected error and class 3 an uncorrectable one in the append words in the same cycle, and the datasheet gave no outcome for the shared table.
     - Medium
     - The table counts both and captures the uncorrectable error first, then the lowest class. The Interface Specification, section 11.3, states the rule.
     - ecc_ram_owner
   * - DR-41
     - A notice reads a double error in the cache-tail, and a refill starts from a pointer outside a 4,096-descriptor store.
     - Low
     - An uncorrectable append word suppresses the refill request, the direct append, the activation and the word's own write.
     - top_ecc_cache_refill
   * - DR-42
     - A configuration word closed by the refresh sweep of an idle node with full headroom still lets the node send on its old headroom.
     - Low
     - Stated in the Interface Specification, section 11.5: the node can be picked until the headroom of its next release is applied. The model exempts those decisions.
     - top_ecc_closed_idle
   * - DR-43
     - The RAM budget listed one bucket-state write per slot, while a release and a configuration or refresh write make two.
     - Low
     - The table lists two writes, and the write-back waits for a cycle without an owner write.
     - None (document)
   * - DR-44
     - One group with an unlimited peak rate carries 256 backlogged subscribers, and a write sets its peak burst to 17,088 bytes. Its headroom after each release is the burst less one debit, and its margin counts 16,765 bytes for the previous slot's pick until that debit is known, so the group check fails every other slot while that burst holds. Slot use over the run fell to 0.993.
     - High
     - A release through a node with an unlimited peak rate returns a peak headroom of 2^25 - 1, so the node is never held at its peak bucket, which is at BURST at every release before its debit. A group with a limited peak rate still needs a peak burst of about 18,000 bytes to take consecutive slots. Both rules are stated in the Interface Specification, section 5.3.
     - top_shadow_full_traffic_group, top_shadow_group_slot_loss
   * - DR-45
     - Enqueues arrive at one per slot into empty queues of new subscribers while 64 deep queues drain on a ready port. Every slot brings a notice activation and a release activation against one activation served per slot, so release activations pile up and decisions are held: slot use 0.013, and a priority packet on an idle port waits 3,714 cycles.
     - High
     - Activations are filtered at their source, so only those that can append are queued, and two activations are served per slot from different activation queues. The list links, the membership RAMs and the subscriber deficit take a second write port (Electra-TM Architecture, section 8.5; Interface Specification, section 5.4.6).
     - top_slot_enqueue_into_empty, top_prio_latency_notice_storm, top_dr03_list_edit_load, top_discipline (cover two_appends)
   * - DR-46
     - Every slot brings a notice and a release activation that both join committed lists, and every decision removes its head. With one membership RAM per list kind written by appends and by the pick edit, the kind needs three writes per slot. The list engine held one decision in three slots for a free write cycle, so slot use fell to 66.7% (50% with the release hold) and the output to 89.6% of line rate.
     - High
     - Membership of a kind is the difference of an append toggle, written only by appends, and a removal toggle, written only by the pick edit, so appends never share a RAM with removals. The second append writes its toggles in the phase 1 cycle from a write stage. The deficit stores the excess append toggle under which it was written and reads as fresh when it differs, so an excess append writes no deficit. The second append's link write waits in a one-entry buffer for the next cycle without a link write of its kind, which is the phase 1 cycle of a removal. No decision is held for the list engine (Electra-TM Architecture, section 8.5).
     - top_slot_enqueue_into_empty, top_throughput, top_slot_drr_8q, sch_act_queues and sch_act_queues_q8 (print the slots with two appends, the buffered link writes and the withheld services)
   * - DR-47
     - On 4x25G with ports 1 to 3 busy, express takes an entry every slot and a class 0 notice for a conforming subscriber on idle port 0 waits behind it for the second activation's round robin, about 10 cycles over the latency budget. The activation holds of decisions also stopped the priority decisions of every port.
     - High
     - The class 0 notice is first in the first activation's order, ahead of express, and is served in every slot, a withheld service and a table access slot included, so its bound is k + 1. Express is at the head of the second activation's order. No decision is held for the activations (Interface Specification, section 5.4.6).
     - top_prio_latency_notice_storm, sch_priority, sch_act_queues (every class 0 notice wait checked against k + 1)
   * - DR-48
     - With table accesses in the slots after a withheld second activation, the second activation missed four slots in a row, so the stated bounds of 24 (k + 1) slots were exceeded (30 (k + 1) in a repeating pattern).
     - Medium
     - A table access does not start in the slot after a withheld service, so a slot without a second activation always follows one that served it. The bounds are restated for the revised service with table accesses counted: class 0 notice k + 1, express 4 (k + 1), the other kinds 24 (k + 1) (Interface Specification, section 5.4.6).
     - sch_storm, sch_act_queues, top_storm_parked_wake (the largest wait of each kind is printed and checked against its bound)
   * - DR-49
     - A buffered membership write of subscriber b met a removal of b through the write port in the cycle of a filter read. The order between the port, the buffer and the RAM was not stated, and read literally the filter saw b as a member and dropped its activation, so b was left out of every list.
     - High
     - Membership has no buffer. The link RAM wrapper returns a write through the port in the read cycle first, then a write entering the buffer in that cycle, then the buffer, then the RAM, and a port write to the buffered word empties the buffer. The wrapper asserts that no write enters an occupied buffer and that the port and the entering write never name one word (Electra-TM Architecture, section 8.5).
     - The wrapper assertions in every scheduler and top-level test, and sch_act_queues, which fills a link buffer 116 times and withholds 5 services at its seed. An unlink of a middle entry can write the buffered word through the port (Electra-TM Architecture, section 8.5). sch_list_bench makes such a write in a directed sequence, reaches it for the predecessor buffer at random, and walks every list afterwards.
   * - DR-50
     - Withholding every activation of a slot whose link buffer is still held stops the notice queues, which cannot be held at their source. With a fill and a withheld slot in turn and notices arriving every slot, the notice queues gain one entry every two slots and overflow after 64 slots.
     - High
     - A withheld service still serves the first activation when it comes from a notice queue, so notices are served in every slot. A run of withheld services then needs a notice that joins a non-empty list of the held kind in every slot while every decision rotates a list of that kind, moves a subscriber into it or unlinks a middle entry from it, and ends within 2 x NUM_SUBSCRIBERS slots. The other kinds wait for such a run, which their bounds do not count. No decision or notice is held for it.
     - sch_act_queues reaches withheld services. No test reaches a run of them.
   * - DR-51
     - With express always at the head of the second activation's order, class 0 notices and express activations arriving at one per slot each take both activations of every slot, and the release, wake-up and fill queues get no service while that lasts.
     - Medium
     - The second activation takes express only when the last second activation was not taken from it, or when no other queue waits, so the round robin of the other queues is used in at least every other slot that serves a second activation.
     - sch_act_queues (express and the other queues filled at once)
   * - DR-52
     - One group at 10 Gb/s holds subscriber 0 with committed rate 0 and subscriber 1 with committed rate 5 Gb/s, equal weights, both backlogged. With the release activation pushed in T + 3, the committed append of subscriber 1 can land in the cycle of the head read, which does not see it. The decision then serves subscriber 1 from the head of the excess list with C_h at or above zero and removes it there, so it rejoins the excess list at the tail with a fresh deficit when C_h falls below zero again. Subscriber 1 got 474 excess picks against 739 for subscriber 0, and its share was 69.6% against 75%, an error of 7.25% against the 2% target.
     - High
     - An excess head that keeps its place with C_h at or above zero stays in place with its deficit unchanged and is moved to the committed list when it is not a member. The move inverts only the committed removal toggle and writes the committed link as before, so the write schedule of the list engine does not change (Interface Specification, section 5.4.5; Electra-TM Architecture, section 8.5).
     - top_dr10_committed_split
   * - DR-53
     - A wheel drain chain held for a whole fine turn (4,096 slots, with the wake-up or evaluation queue full and the other fine lists empty) had its list detached again by the cursor, which flipped the list's epoch back to the chain's. A retime of a held entry then unlinked it from the new list, so the entry was woken before its new slot, drained a second time, and a drain followed a broken link.
     - High
     - The lane keeps the fine slot of its drain and queued chains, and a fine detach waits while the cursor is on the slot of the drain chain. A coarse detach already waits until the migration chain is empty. The wheel conservation proof now proves that the drain chain's list is not detached again instead of assuming it (Electra-TM Architecture, section 7).
     - fv_whl_stall_sim (the cursor must wait at the held chain's slot), the wheel conservation proof of make formal

The list heads and tails of the list engine and the group state of the port
level were moved from flops into RAMs (Electra-TM Architecture, sections 8.5
and 8.10), and the new structure was reviewed from the requirements and the
architecture alone. The findings of that review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-54
     - At NUM_SUBSCRIBERS = 256 the scheduler's initialization sweep writes only words 0 to 255 of the group peak and flight RAMs. A group above 255 starts with the power-up contents as P_h and F, so its margin is wrong from its first pick on, and it can starve or take more than its one decision before its first release.
     - High
     - The port level clears the peak and flight RAMs itself, one word a cycle for 512 cycles after reset, and the scheduler reports its initialization done only when the clear has ended as well. A bound assertion checks that no group update arrives during the clear.
     - sch_random_ram_init (every RAM of the scheduler starts from random contents at 256 subscribers), and the group margin shadow of the scheduler checker in every scheduler and top-level test
   * - DR-55
     - The update list of the group state named no rule for the group's fresh flag. A group whose lists empty in the edit of cycle 3 has its deficit written by the late debit of cycle 4, and a reader who does not set the flag again skips the group twice when it returns, which changes the decision.
     - High
     - The rule of the Electra-TM Interface Specification, section 5.4.3, is stated in the update list: set in every phase 1 cycle with both normal lists empty and no skip, cleared by a skip and by the late write of a moved excess pick. The design keeps it unchanged.
     - sch_drr_skip, sch_discipline, sch_discipline_ports (every decision checked against the model)
   * - DR-56
     - The sign after a late debit was said to be laid over the group's flop until the next cycle 3. A release of the same group in cycle 4 then seemed hidden from the check of cycle 5, which would pick a group that is not peak-eligible.
     - Low
     - The overlay serves the port select of cycle 4 only, and the check reads the group's own flop, which holds the release. The text now says so. The design already worked this way.
     - The margin sign assertion of the scheduler checker against its shadow margin, and the group headroom assertion at every pick, in every scheduler and top-level test
   * - DR-57
     - A group wake-up that meets a release was not tied to a cycle of the release, which spreads over T to T + 3, nor was the cycle in which the release lowers the count.
     - Low
     - The text names the cycle T + 2, in which the release applies its headroom and lowers the count, and the flags take the release's values. The rule is the specification's (Electra-TM Interface Specification, section 5.4.8) and is unchanged. The reason given for it in section 8.1 was not revisited.
     - sch_park_many, top_dr14_committed_rewake (every decision checked against the model)
   * - DR-58
     - Read as a read in T + 1, the in-flight table would give the release its group only in T + 2, where the release read of the flight RAM meets the late read. A group wake-up taken in phase 1 would write P_h beside a release.
     - Low
     - The text says that the in-flight table is read in T, and that group wake-ups are taken only in phase 0. The design already worked this way.
     - Lint and elaboration (each group RAM has one read and one write address), and the scheduler and top-level tests
   * - DR-59
     - The RAM port budget said that no RAM has a second bank, while the list storage splits the heads and tails into two banks by writer with a bank flop per word. Built from the budget alone, one head and one tail RAM per kind would take two writes in a phase 0 cycle in which both activations append to lists of one kind in two groups.
     - Low
     - The budget now says that the list heads and tails are the only state split into two banks by writer, and points to the bank flops. The design has the two banks.
     - sch_list_two_groups (both activations append to one kind in two groups in one cycle, and the second bank is read back), sch_storm, sch_act_queues
   * - DR-60
     - The peak sign was called the idle flag of the group table. Read literally, a group after reset would never be idle and every port write would be refused.
     - Low
     - The peak sign is described as one input of the idle test of a guarded field (Electra-TM Interface Specification, section 7.1).
     - sch_cfg_guard

The mends of committed starvation, stale headroom after rate writes, DRR
turns after wake-ups and stale list entries were reviewed from their
specification text before their logic was written. The findings of that
review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-61
     - A configuration return pushes a wake-up activation of its subscriber or queue without the room that holds back the wheel's wake-ups. With 28 wake-up activations waiting, a run of withheld services and a commit every 50 cycles, the fifth commit finds the queue full and its activation is lost, so the subscriber starves again.
     - High
     - The token engine starts a configuration write of a level only while the wake-up activation queue of that level has room, and while a write waits the wheel's wake-ups of that level stop at 27 entries, so the write gets the next freed entry (Electra-TM Architecture, section 8.1).
     - sch_cfg_return, sch_random_writes, top_committed_raise_shadow
   * - DR-62
     - A group with an unlimited peak rate is written to 9.8 bytes a cycle with a 722-byte burst under traffic of 9,216-byte packets. The configuration return is applied 10 to 11 cycles after the write, and the group checks in between pick on the old headroom, up to five picks past the new bucket.
     - Medium
     - The scheduler clamps the written node's headroom to the new peak burst from its own table request until the configuration return, and a group takes a clamp return beside its table access, before the token engine applies the write. A write after an unlimited rate sets the bucket to the new burst, so the clamp is exact. Only decisions in flight at the write are exempt (Electra-TM Interface Specification, sections 5.3 and 5.4.8).
     - sch_clamp_write, sch_clamp_write_q1, top_peak_clamp_group_direct, top_peak_clamp_group_shadow, top_peak_clamp_sub_shadow, top_peak_clamp_queue_direct, top_peak_clamp_burst_lower
   * - DR-63
     - A write hold that took a written group out of its band until its configuration return cost about five port selects per write, and a held head subscriber was removed from its lists. With a third of the commits at the group, slot use fell to 0.92 to 0.95.
     - High
     - The hold was not kept (DR-62).
     - top_shadow_full_traffic_group
   * - DR-64
     - A peak wake-up that made the deficit fresh forgave a shaped node its debt. A weight-1 group of 9,216-byte packets with a 6 Gb/s peak rate beside a weight-8 group on a 10 Gb/s port took about 60% of the port against a share of 11.1%.
     - High
     - Debts are kept at a wake-up. A node alone at its level (a group alone in the excess band of its port, a subscriber alone in its excess list, an excess class alone in its subscriber) is not held by its deficit, because an owed turn costs throughput only where no sibling can use it (Electra-TM Interface Specification, section 5.4.5).
     - top_group_fairness_parking (listed: 3.9% against 2%, because a parked node takes no DRR turn while parked), sch_drr_alone, top_wake_turns_group_rate, top_wake_turns_queue_rate
   * - DR-65
     - A group alone on its port with 9,216-byte packets and PORT_QUANTUM 256 was skipped about 35 times per packet in consecutive slots, because a skip did not move PN, while ports 1 to 3 carried 64-byte traffic. Slot use was about 0.10.
     - High
     - A group alone in the excess band of its port is not skipped, and a skip sets PN to the next port like a pick (Electra-TM Interface Specification, section 5.4.3).
     - sch_drr_alone, top_wake_turns_slot_use
   * - DR-66
     - Charging the pick one slot after a rotating pick of the same group to the group's next turn makes a group skip once per turn when its debit exceeds half its quantum. Four groups with PORT_QUANTUM 1,024 and 600-byte debits used 0.853 of the slots, one group alone with debits of one quantum 0.600.
     - Medium
     - A group alone on its port is not skipped (DR-65). The slot cost is stated: no skip and no spent DRR decision while weight times PORT_QUANTUM is at least twice the largest debit for every group with a sibling on its port, and at least the largest debit for every subscriber and queue with a sibling (Electra-TM Interface Specification, section 5.4.3).
     - top_slot_drr_4q, top_slot_16_subs, top_wake_turns_slot_use_unshaped (listed: 0.778 against 0.999, below that quantum)
   * - DR-67
     - The unlink of a subscriber from the other normal list was specified without the write of its excess deficit. A subscriber unlinked twice would read a stale deficit at its next excess append.
     - Medium
     - An unlink from the excess list writes the deficit's append toggle, so the deficit reads as fresh at the next append, and the predecessor RAMs, the unlink forwarding and the RAM port rows are given (Electra-TM Architecture, section 8.5).
     - sch_list_unlink, sch_list_unlink_mix, sch_list_bench
   * - DR-68
     - No test reached a port write to a link or predecessor word that waits in the link buffer.
     - Low
     - The list engine bench makes such a write in a directed sequence.
     - sch_list_bench
   * - DR-69
     - A group with an unlimited peak rate and three subscribers backlogged with 9,216-byte packets takes a commit to 9.8 bytes a cycle with a 722-byte burst. A write notice that reaches the scheduler two cycles after the token engine applies the write leaves the group checks of the next five cycles on the old headroom, so three picks follow past the new bucket. A subscriber level one cycle after the write picks on the old headroom in the same way.
     - High
     - The scheduler clamps the written node's headroom from its own table request of the write, which comes before the token engine applies it, until the configuration return. A group takes a clamp return beside its table access, and a queue or subscriber margin is read as the lower of P_h and the new burst. Only decisions in flight at the write are exempt (Electra-TM Interface Specification, sections 5.3 and 5.4.8).
     - sch_clamp_write, sch_clamp_write_q1, top_peak_clamp_group_direct, top_peak_clamp_group_shadow, top_peak_clamp_sub_shadow, top_peak_clamp_queue_direct
   * - DR-70
     - A clamp from the table request needs the old burst of a node whose old rate is unlimited, and the scheduler does not hold it. Reading the unlimited headroom as 0 until the token engine names the lower burst holds the written node for about 20 cycles per write. With one unlimited group over 256 backlogged subscribers and a third of the commits at that group, about 15% of the slots would go unused.
     - High
     - A write after an unlimited rate, peak or committed, sets the bucket to the new burst, so the new burst bounds the bucket after every write and the clamp needs only the request. No peak clamp is made for an unlimited new peak rate, and C_h is clamped only for a zero new committed rate (Electra-TM Interface Specification, sections 5.2 and 5.4.8, and Electra-TM Architecture, section 6).
     - tok_directed, top_peak_clamp_burst_lower, top_peak_clamp_committed_zero, top_shadow_full_traffic_group
   * - DR-71
     - The clamp of a queue write starts in the first cycle of the scheduler's table request, which no signal given to a model showed, so a model could not place the first decision that is held.
     - Medium
     - ``cfg_tbl_sch_valid`` is one of the internal signals for verification (Electra-TM Interface Specification, section 5.6).
     - top_peak_clamp_queue_direct
   * - DR-72
     - A subscriber write that moves a backlogged subscriber to another group, with a 1,024-byte burst, is refused by the scheduler, but only at its own access, which can wait any number of slots. A clamp started at the request removes the subscriber at its head, and after the refusal no return, release or notice appends it again, so its 48 stored descriptors never leave.
     - High
     - A subscriber or group write is pending only from the cycle after the scheduler's access accepts it. The token engine is asked only after that access, so every decision after the write is still held, and a refused write is never pending (Electra-TM Interface Specification, section 5.4.8).
     - sch_clamp_write, sch_clamp_write_q1
   * - DR-73
     - The clamp of a group wake-up under a pending write put a 26-bit compare on the wake-up headroom input. Its path into the group margin signs had 2 ps of estimated slack and missed by 495 ps in the scheduler's layout.
     - Medium
     - A peak wake-up is applied only to a group with nothing in flight, and the new burst is above zero, so the signs come from the raw headroom. The room flag also needs a burst of 16,765 bytes or more, which a register gives, and the lower P_h is formed in the write stage of the peak RAM (Electra-TM Architecture, section 8.10).
     - sch_clamp_write, synthesis of etm_sch
   * - DR-74
     - The mutant that removes the group wake-up clamp survived, because the scheduler bench's wheel returned a headroom of zero, and its row was taken out of the mutant table.
     - Medium
     - The row is kept. The bench offers a group wake-up with the bucket as its headroom while a write with a 2,048-byte burst is pending, and with the mutant the group is picked on 40 KB.
     - sch_clamp_write (M144)
   * - DR-75
     - The scheduler laid out at s256_q4_d4k_rf missed setup by 495 ps at the slow corner on 5,333 endpoints. Apart from the port select's candidate decodes, the group wake-up node and headroom inputs into the group signs (up to 495 ps), the registered outputs (up to 233 ps), the table data into the port members (144 ps) and the fresh flags (140 ps) missed.
     - High
     - The port select registers group numbers only and the check decodes them, the picked mask is a flop per group, the port members are written from the registered port field and mode, and a skip clears the fresh flag in the next phase 0, with no decision changed (Electra-TM Architecture, sections 8.9 and 8.10). The port select registers get a maximum delay 400 ps under the clock in synthesis alone, its selection logic is built as a search over blocks of groups, and its global placement times the registered outputs with the tree latency. The layout of this release meets setup by 1.9 ps at the slow corner (Electra-TM Verification Plan, section 5.2).
     - Layout of etm_sch at s256_q4_d4k_rf, scheduler tests
   * - DR-76
     - The text said that each picked flop takes the pick of its group, but not when. Read as set on a pick only, the group of an older pick would stay out of the alternate after a check that picks nothing.
     - Low
     - The picked mask is written in every phase 1 cycle, so a check that picks nothing clears it (Electra-TM Architecture, section 8.9).
     - Scheduler tests (sch_*)
   * - DR-77
     - Mutant rows named the text and lines that the port select change rewrote or moved, so M53 no longer matched its line.
     - Low
     - The rows of the port files follow their new text and lines.
     - make mutants for M26, M28, M53, M111 to M113, M118, M137 and M139
   * - DR-78
     - A group wake-up registered in W and applied in W + 1 is seen by the check of W + 1 through a compare with the registered node. Forwarding every flag of the wake-up would let a committed wake-up with a headroom of 500 bytes lift the margin sign of a group with two picks in flight and a margin of -2,000 bytes, and the check would pick it past its peak bucket.
     - Medium
     - The check of W + 1 takes only the flags of an applied wake-up's kind, the margin sign and room of a peak wake-up or the committed sign of a committed one (Electra-TM Architecture, section 8.10).
     - Scheduler tests (sch_park, sch_drr_wake_group), the margin sign assertion of the scheduler checker
   * - DR-79
     - Group A of weight 1, limited to 7.8125 bytes a cycle with a 640-byte peak burst, sends 9,216-byte packets beside group B of weight 2 with 64-byte packets, PORT_QUANTUM 256. A parks after each packet with its deficit near -9,000 bytes and took no turn while parked, so after each wake-up it was skipped once per turn of B, some 36 skips, and its release came hundreds of cycles after its bucket was back at zero. A carried 5.44 bytes a cycle (-30.4%).
     - High
     - A turn that ends at or below zero raises D above zero at once and counts the rounds owed. A group that owes rounds is out of the excess band, and its rounds pass with the turns of its siblings and in every slot without an excess-band group, parked or not (Electra-TM Interface Specification, section 5.4.3).
     - sch_drr_owed_rate, top_park_group_rate_w1_w2 and the other top_park_group_rate tests
   * - DR-80
     - As DR-79 with A at 18.75 bytes a cycle and a 1,024-byte burst beside B of weight 8. The turns that B took while A was parked were not counted against A's debt, so A repaid it in full after each wake-up and took 0.1085 to 0.1091 of the bytes against 1/9.
     - High
     - The rounds of DR-79 pass while A is parked, so A is charged only for the rounds that B has not taken by its wake-up.
     - sch_drr_owed_share, top_group_fairness_parking, top_park_group_share tests
   * - DR-81
     - A group of one subscriber of 1,500-byte packets beside a group of 200 subscribers of 64-byte packets, PORT_QUANTUM 256, every port at 0xFFFF. After each packet the group owed five turns, each a group skip that took a slot, so 0.778 of the slots carried a release against 0.999.
     - High
     - Group skips are gone. Owed rounds take no slot. A port whose groups with backlog all owe rounds still makes no normal decision for up to the smallest count in slots, one round a slot, so two unshaped groups of 9,216-byte frames at weight 1 carry about 0.973 of a 0xFFFF port. That case and the wake-up delay it gives a group are stated in the Electra-TM Interface Specification, sections 5.3 and 5.4.3, and listed as a known issue.
     - sch_drr_owed_idle, top_wake_turns_slot_use_unshaped
   * - DR-82
     - The check one slot after a group's last pick picks another group h of the same port, which passes the groups from the pointer up to h, and the group's rotation in the same cycle then set the pointer back to the group plus one. The next pick of h passed those groups a second time. Groups with 1,500-byte and 9,216-byte packets behind a 2,000-byte peak burst beside an unshaped group of 64-byte packets, weights 1, PORT_QUANTUM 256, took 0.316, 0.368 and 0.316 of the bytes against a third each.
     - High
     - A rotation keeps the pointer of an excess pick of another group on its port made by the check of its cycle, because that pick has begun the next turn (Electra-TM Interface Specification, section 5.4.3).
     - sch_drr_owed_mixed (path rotate_under_pick)
   * - DR-83
     - An idle pass was made in every slot without an excess-band group. Slots of committed service counted as rounds, so with B at a committed rate of 0.3125 bytes a cycle the parking group A of DR-80 took 0.1345 of the excess. The slot after each pick counted too, because a pick holds the largest debit in its group's margin for one port select, so with B's peak limited to 31.25 bytes a cycle, an 8,192-byte burst and 1,500-byte packets A took 0.2217.
     - High
     - An idle pass needs a port with no group in the committed or the excess band and no pick in the check before (Electra-TM Interface Specification, section 5.4.3).
     - sch_drr_owed_mixed (path idle_after_pick), sch_drr_owed_share
   * - DR-84
     - A group whose packets all debit zero bytes (LENGTH up to 128, adjustment -128, overhead 0) never ends its turn, so the pointer stays on it and no group of its port is passed.
     - Low
     - A zero debit lowers a group's deficit by one byte (Electra-TM Interface Specification, section 5.4.3). Margins and buckets keep the debit.
     - sch_drr_zero_debit
   * - DR-85
     - A subscriber that parks after every packet left its excess list with the debt of that packet, and the append of its wake-up made its deficit fresh. With 9,216-byte packets, a 256-byte quantum unit and weight 1 beside a sibling of weight 8, it took 0.543 of the bytes at its peak rate against a weight share of 1/9.
     - High
     - The deficit is kept across a removal and an append. A subscriber in debt with normal backlog stays in the excess list whatever its margin and is skipped at each turn, so the turns its siblings take while it is parked repay its debt (Electra-TM Interface Specification, section 5.4.5).
     - sch_drr_park_share_sub (share 0.1111 against 1/9)
   * - DR-86
     - A queue that parks after every packet kept its debt but was no excess candidate while parked, so it repaid after its wake-up the rounds that its siblings had already taken, and got less than its weight share.
     - Medium
     - A parked class in debt with a servable head is an excess candidate while a class of its subscriber is open, and a class in debt is held unless it is the only candidate (Electra-TM Interface Specification, section 5.4.5).
     - sch_drr_park_share_queue (share 0.1111 against 1/9), sch_drr_queue_weights (0.1111 against 1/9)
   * - DR-87
     - A lapse of every debt of an excess list after one skip of each member, meant to save slots when no member was out of debt, also forgave members that were eligible and only in debt. Whenever every packet exceeded its quantum, weights and packet sizes stopped mattering (two subscribers of weights 1 and 8 with 9,216-byte packets took half each). The queue level forgave in the same way by serving a class in debt, and making it fresh, when no other candidate was out of debt.
     - High
     - There is no lapse. Debts are repaid one quantum at each turn at both levels. An excess class that is the only candidate is served whatever its deficit and has its deficit after the debit raised by whole quanta into (0, Q], so it keeps its place in the round when a sibling returns (Electra-TM Interface Specification, section 5.4.5).
     - sch_drr_queue_weights, sch_drr_queue_park_beside (share 0.5000 against 0.5), sch_drr_queue_remainder, sch_drr_debt_group (equal bytes, group rate 2.0000 against 2.0)
   * - DR-88
     - A subscriber or queue in debt spends one decision for each turn of its siblings, eligible or parked, when Q is below the largest debit, up to floor(L / Q) for a packet of debit L. Its group keeps its port's DRR pointer while they are made, because a spent decision neither debits nor rotates the group. The list is read one head a decision and the class choice writes one queue deficit a decision, so an owed turn cannot be passed over without a visit at these levels.
     - Low
     - Open, stated in the Electra-TM Interface Specification, section 5.4.3, and in the known issues of the Verification Plan. No spent DRR decision is made while Q of every subscriber and queue with a sibling is at least the largest debit, which covers the requirements' slot-use case of 64-byte packets.
     - sch_drr_debt_group (35.06 spent decisions a packet against the bound of 36)
   * - DR-89
     - Mutant rows named the lines of the subscriber level that the change rewrote or moved (P02, M115, M116, M121, M122 and M123 changed text).
     - Low
     - The rows follow the new text and lines, and M170 to M173 plant faults in the owing classes, the rotation of a subscriber left in debt and the raise by whole quanta. All of them are killed.
     - make mutants for P02, M29, M114 to M117, M121 to M123 and M170 to M174
   * - DR-90
     - A move whose debit is 0 (a negative adjustment larger than the length and overhead) left a subscriber or queue deficit unchanged, so a node whose packets all debit 0 never ended its turn and held its siblings off.
     - Medium
     - Such a move lowers the deficit by 1, as at the group level (Electra-TM Interface Specification, section 5.4.5).
     - sch_drr_sub_zero_debit (class 1 of 128-byte packets at an adjustment of -128 beside two other nodes, all moving), mutant M174
   * - DR-91
     - A group was taken as alone in the slot after an excess pick of another group of its port, before that pick's update could raise the other group's owed count. The lone group's update then rotated with a fresh deficit, and its next pick passed the owing group for a turn of one packet, so a group that parks after each packet waited one round fewer than its debt. A weight-1 parking group beside a weight-8 group of two subscribers took 2.35% more than 1/9.
     - High
     - A group is alone only when the check of the slot before made no excess pick of another group of its port (Electra-TM Interface Specification, section 5.4.3).
     - top_park_group_share_2subs (0.086%), top_park_group_share_3subs, mutant M176
   * - DR-113
     - At line rate the notices and fills of one class read its append word in every cycle, and after 4,096 such cycles the append scrubber holds the fills until it gets a read. The rule of fill taking left this hold out, so a model took the held fill one slot ahead of the design. With 32 groups of one port at full slot rate it expected the cache-tail of subscriber 27 to move where the design, still without the fill, reported a spent wait.
     - Low
     - The rule of fill taking includes the scrub hold (Electra-TM Interface Specification, section 5.4.7), and the model follows it. The design is unchanged.
     - top_group_fairness_many, top_cache_scrub_hold

2. Changes to the plan
======================

The specification departs from the plan in the points below.

* The cache-tail pointer of each queue belongs to the scheduler, because the
  ordered pipeline that decides whether a length enters the cache also
  writes it. The queue table keeps head, tail and depth.
* The debit (length, adjustment and overhead) is computed by the scheduler
  at the pick, because the in-flight headroom check needs it, and travels in
  the decision record to the dequeue arbiter.
* Wheel entries are trusted by a stale bit per node and kind instead of an
  epoch count, because a wrapping epoch could trust an old entry.
* A wake-up is applied only to a node with no decision in flight. Releases
  of decisions in flight return newer headroom and re-arm the wheel, so a
  wake-up racing them could only restore stale headroom.
* Descriptor fetch is given six cycles of the latency budget and the margin
  two, where the plan had four and the output two.
