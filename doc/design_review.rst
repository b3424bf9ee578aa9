Design review
=============

The architecture was reviewed before design work began, by working concrete cases through it: operations meeting on the same state, full queues, errors and resets in mid-operation, and the budgets recomputed. A second review of the plan and the requirements added the cases R1 to R5. The cases M1 to M3 come from the rework of the multicast lane, P1 from the throughput runs with failed links, I1 and I3 from simulating the RAM wrappers in the form that synthesis builds, and I2 from the timing work on the egress scheduler. The cases C1 to C12 come from a review of the shaper charge and the cut token (``doc/credit.rst``, Shaper charge). The cases C13 to C16 come from a review of the receive control queues and the status intake (``doc/interface.rst``, Receiving control cells, and ``doc/credit.rst``, Status intake), and their fix columns give what must still change. The cases S1 to S5 come from a review of an egress admission check that kept one credit balance per source (grants added, admitted cells subtracted) and refused the packets of a source past an allowance. The check was replaced by one per flow (``doc/egress.rst``, Admission by flow credit), because of S1 to S3. The cases H1 to H6 come from a review of the held-cell maps of the reorder engine (``doc/reorder.rst``, Timers). Every finding below changed the design or the specification as stated, except where its fix column says that nothing was changed and why.

The last column names the test or run that covers each finding. Where a test fails on this revision, it runs as an expected failure, and the README lists it among the known issues.

.. list-table::
   :header-rows: 1
   :widths: 6 8 36 30 20

   * - Finding
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - O1
     - high
     - With four links down every link is busy about 96 percent of the time and XOFF travelled only in idle words, so a receive FIFO overflowed and cells failed CRC.
     - XOFF rides in every cell header as well as in idle words, and the receive FIFO holds the flow-control round trip plus one cell.
     - ``link`` unit ``test_fifo_no_overflow`` and ``test_xoff_stops_next_cell``; top ``fabric_xoff`` and ``sustained_link_load``
   * - O2
     - high
     - In a four-adapter mesh a quarter of uniform traffic is for the adapter itself, which no link reaches, so those VOQs aged out.
     - A loopback lane from the spray into the egress cell path in mesh mode. Mesh throughput is reported against each peer's share of the links.
     - top mesh ``loopback`` and ``random_traffic``
   * - O3
     - critical
     - With 20 free buffers in bank 0, 40 in bank 1 and a 36-cell packet being read from bank 1, the 21st arriving cell found no buffer and the packet was delivered short.
     - When the bank opposite the read has no free buffer, the read yields for one cycle.
     - ``ibuf`` unit ``bank_yield_nearly_full``; ``ebuf`` unit ``bank_yield_near_full``
   * - O4
     - high
     - A multicast cell waiting for its busy pinned link held the shared data lane, and unicast fell to about 90 percent.
     - Every pick reserves a transmit slot first, and multicast is eligible only when its pinned link has a free slot.
     - ``isched`` unit ``multicast_pinned_link`` and ``multicast_link_xoff``; top ``multicast_beside_unicast`` (unicast offered at 0.95 of the shaped line rate keeps its rate while a multicast flow waits on a link held in XOFF, and no cell starts on that link). Unicast leaves at 1.00 of the offered rate, because a group is also sent as soon as it grows by ``STATUS_STEP`` units (``doc/credit.rst``, Status pacing), where one status per refresh period left 0.976
   * - O5
     - medium
     - With about 1 us of fabric latency every status crossing a credit in flight showed C below G and tripled credit traffic.
     - A fixed age of one refresh period cannot work for every fabric delay. Each flow instead awaits its oldest credit not yet shown by a status, and counts it lost only when a status arrives later than the source's round trip, learned from the time until earlier credits were shown (at least one refresh period, ``RESEND_WAIT`` before the first). Credits for one source are packed up to eight to a cell. Credit is granted and resent only toward reachable sources, so none is counted that the control lane must drop.
     - ``esched`` unit ``resend_after_lost_credit``, ``statuses_during_grants``, ``resend_after_long_round_trip``, ``resend_wait_before_round_trip`` and ``grants_only_to_reachable_sources``; ``esched`` credit case ``credit_probe_handover``; ``make model``; top ``credit_resent_after_loss``, ``no_resend_at_one_microsecond`` (425 cycles each way) and ``no_resend_within_refresh`` (150 cycles each way), both with no resend in about 200 credits per adapter.
   * - L1
     - critical
     - A peer reset let the peer take the old E as a huge backlog, or ignore a rebased E forever; two quick resets or an APB reset could hide or fake an epoch change.
     - The egress flow adopts R := E and G := C whenever it is unsynchronized or inconsistent, nobody rebases, and the core samples the session only when it leaves reset.
     - top ``peer_reset_under_load``, ``core_reset_alone`` and ``apb_reset_alone``; top mesh ``peer_reset``; ``make model`` (message model with resets)
   * - L2
     - critical
     - A destination removed in mid-packet left a cell with no eligible link blocking the single data lane, and the flush waited behind it.
     - Link slots are reserved at pick time, packets in progress to an unreachable destination are abandoned and their cells freed, and flushes use a free path.
     - top ``destination_removed``; ``isched`` unit ``abandon_and_flush``, ``flush_window_arrivals`` and ``flush_beside_multicast``; ``ibuf`` unit ``flush_report_window`` and ``flush_beside_walks``
   * - L3
     - high
     - A 20,000-byte packet was only poisoned at its end and took more buffers than the one-packet reserve.
     - The packet is cut at 9,216 bytes, the cell at the limit is poisoned and ends it, and the rest is discarded without buffers.
     - ``pkt_in`` unit ``test_sizes`` (over-length packets); top ``over_length_near_full``
   * - L4
     - high
     - A lost last cell of a burst's last packet started no timer, stranded 35 buffers and delayed the next packet by a full timeout.
     - An open packet with nothing held is reclaimed by its own timeout, and the context resumes at the next start of packet.
     - top ``link_fail_mid_packet``; ``reorder`` unit ``slow_open_packet`` and ``random_loss``
   * - L5
     - high
     - An uncorrectable next pointer stopped its VOQ, which held its whole (destination, class) stream and leaked buffers until reset.
     - Each next pointer is stored twice with its own SECDED, and a double error in one copy is repaired from the other.
     - ``ibuf`` unit ``pointer_copy_repaired``
   * - B1
     - critical
     - Dequeue and enqueue needed three or four accesses to two single-port banks per cell, at most 0.67 cells a cycle against 0.94 needed.
     - Next pointers live in their own 1R1W RAM and cell metadata is written in the data row.
     - ``ibuf`` unit ``stream_one_voq`` and ``announcements_run_ahead``; ``isched`` unit ``one_voq_line_rate``, ``backlog_deeper_than_length_list``, ``backlog_two_cell_packets`` and ``backlog_mixed_sizes``
   * - B2
     - critical
     - Letting any credit start a packet let 255 sources each send 9,216 bytes on one 2 KiB credit, 2.35 MB into a 1.5 MiB egress buffer.
     - A packet starts only when its credit covers it, or a maximum packet while it is still arriving, and idle credit is capped by a budget that also counts one maximum packet per idle-start flow.
     - top ``random_hotspot``; ``ebuf`` unit ``credit_overshoot_onset`` at full size, with early staging: the 32 sources the default idle budget admits each start a 9,216-byte packet toward one port, and every cell is taken and delivered with the output stalled and with it ready 30 percent of the time. At the reduced size the reset ``IDLE_BUDGET`` of 1,024 units admits at least five such sources. Top ``credit_overshoot_onset`` and ``credit_overshoot_default_budget`` on the reduced build: 14 Python sources start a 9,216-byte packet each toward one port of an RTL adapter at once, all 14 on idle credit with ``IDLE_BUDGET`` sized to the egress buffer and 6 at the reset value, with no egress drop and every packet delivered.
   * - B3
     - high
     - About 2,400 held cells in 1,024 sets of eight overflowed a set in roughly half of all gap events, with no overflow path.
     - Two-choice placement, a small stash, and link flow control instead of a drop.
     - ``reorder`` unit ``stash_overflow_hold``; top ``skew_and_gap_hold`` (at the reduced build's line rate) and ``skew_at_context_start``. The extra packet that ``skew_and_gap_hold`` lost was not lost to a gap. It was the first packet of a stream after B's reset, whose start of packet took the slow path and waited behind another cell at the fabric port, so it reached B 869 cycles after a later cell of its packet, past the start hold of ``SKEW_HOLD`` (then 850 cycles). The early statuses and the learned round trip only moved the time of that first packet. ``SKEW_HOLD`` now defaults to 1,275 cycles, 2 us of path skew plus 1 us of queueing, and ``skew_at_context_start`` (24 contexts starting under the skew, largest arrival skew 995 cycles) lost 12 packets at 850 cycles and none at 1,275
   * - B4
     - high
     - A 0.6 us scanner sweep plus resends took 110 percent of 20 links.
     - The scanner is paced to one sweep per refresh period, resends are limited as in O5 and credits are packed. The throughput target is measured at 16 adapters and the 256-adapter load is reported beside it.
     - ``req`` unit ``refresh_under_load``, and ``make perf`` (``doc/performance.rst``): with four links down, control cells take 0.105 of the link words A receives at 16 adapters (``uniform-mix-spread``), 0.185 at 64 (``control-64-spread``) and 0.239 at 256 (``control-256-spread``, about 0.95 control cells a cycle). At 256 adapters A delivers 204 Gb/s, limited by one credit per 200-byte packet of the low-rate flows, and 674 Gb/s with those flows silent (``control-256-quiet``, share 0.076). These figures were taken before the plane-capacity rows were added, after which A counts about 3,000 gap timeouts at 64 and 256 adapters. The target is not met at 16 adapters either. Early statuses (``doc/credit.rst``, Status pacing) move the share of ``control-64-spread`` from 0.218 and 0.176 (sent and received) to 0.221 and 0.174, of ``uniform-mix-up`` from 0.092 and 0.080 to 0.099 and 0.087, and of ``control-256-spread`` from 0.218 and 0.225 to 0.226 and 0.230.
   * - B5
     - medium
     - Enqueues read and wrote E almost every cycle, so status reads starved and refreshes slipped to 10 us.
     - New counts arrive as events, the count tables are written only by events and read eight wide, and the per-group flags are flops.
     - ``req`` unit ``refresh_under_load``
   * - R1
     - critical
     - A credit still in flight after a source reset made C jump to 300,032 units on an empty VOQ, about 19 MB of credit, and the next status made the egress adopt it.
     - Status cells carry an 8-bit session number that changes at every core reset, credit cells echo it, and the source ignores any credit whose echo is not its current session.
     - ``isched`` credit cases (``test_isched_credit_cases``), ``csr`` unit ``apb_reset_keeps_session``, ``make model``
   * - R2
     - high
     - With class weights 15 to 1 and 128 light-class streams, each stream sent a cell every 4.8 us, and a gap timer running on an open packet with nothing held discarded every multi-cell packet of that class.
     - The gap timer runs only while a later cell is held. An open packet with nothing held has its own timeout of 64 us by default.
     - ``reorder`` unit ``slow_open_packet``
   * - R3
     - high
     - An empty VOQ holds at most 2 KiB of credit, so a 4 KiB packet could not start until a new credit crossed the fabric, far beyond the 48-cycle latency target.
     - A packet that arrives at an empty VOQ holding any credit starts at once and may overdraw by less than one maximum packet. The egress budget counts that overdraft for every flow that holds idle credit.
     - ``isched`` unit ``idle_start_and_overdraft``; top ``latency`` and mesh ``latency`` (ingress latency of an empty VOQ holding credit)
   * - R4
     - high
     - An uncorrectable word found in the 30th buffer of a 9,216-byte packet while it was being sent left 29 beats delivered.
     - Each packet is checked whole in an output staging buffer before its first beat, so a bad packet is discarded whole. Long packets are copied into the staging buffer while they arrive, so the check does not add to the egress latency.
     - ``ebuf`` unit ``ecc_errors`` and ``early_staged_ecc_error`` (the error in the last cell of a packet staged while it arrived); top ``double_bit_error``
   * - R5
     - medium
     - After a timeout with nothing held, the context resynchronized on the first start of packet to arrive, so a packet overtaken by a faster path was dropped as a duplicate.
     - The context keeps its expected sequence number after a timeout and expects 0 after a seen sender reset. Where neither is known it holds arrivals for the maximum skew and begins at the lowest start of packet.
     - ``reorder`` unit ``peer_reset_overtake``
   * - M1
     - high
     - Multicast was sent one packet at a time on its pinned link, so all multicast ran at one link's rate (about 0.06 cells a cycle), and a packet waiting for a backpressured link held every other multicast packet.
     - The scheduler walks the cells of complete packets off each class queue without waiting for the head announcement, stages them per class until the announcement names the packet's group, and queues every cell's buffer on its link, up to 256 cells a link. A dequeue command carries one walk and one send by buffer. Packets of one class then leave on several links at once, so the spray numbers multicast cells per (class, link) and puts the link in the packet tag.
     - ``isched`` unit ``multicast_rate_all_links``, ``multicast_rate_one_class`` and ``multicast_rate_mixed_sizes`` (full size), ``multicast_link_xoff``; ``ibuf`` unit ``multicast_walk_ahead`` and ``announcements_beside_walks``; ``spray`` unit ``test_multicast_numbering``
   * - M2
     - high
     - When a lost link's buckets moved, the next cells of a flow could leave on the new link while earlier cells of the flow waited in the old link's queue or were still in the fabric, and arrive first.
     - The cells queued for a link that holds no bucket are relinked in order to the links their buckets name now, each packet whole, and only the packet already started on the lost link is freed and counted in ``ABANDONED_CELLS``. From the first moved bucket until the relink ends, only the rest of a packet partly queued on a link that keeps its buckets joins a link queue, and the relink waits until that packet is queued whole. A link that takes over a bucket sends no multicast for ``SKEW_HOLD`` cycles.
     - ``isched`` unit ``multicast_link_lost``, ``multicast_link_lost_spread``, ``multicast_relink_behind_locked_packet`` and ``multicast_relink_second_loss``
   * - M3
     - medium
     - With packets of one class sent on several links at once, a receiver can hold far more open multicast packets than the eight reassembly entries, and a start that found the table full was dropped without a trace.
     - The reassembly table and the egress buffer's multicast packets grow to 32 entries, and a start that still finds the table full is counted in ``MC_TABLE_DROPS``.
     - ``reorder`` unit ``mc_table_full``
   * - P1
     - high
     - Links 0, 4, 8 and 12 of adapter A failed, all in plane 0, so A kept two of its six links there. Every reachability row of plane 0 still named A, so every source sent a quarter of its cells for A through that plane. At 800 Gb/s that is 200 Gb/s for two links that carry about 100. The cells waited in the fabric past the gap timeout, and A delivered 51 to 521 Gb/s.
     - A fabric names a destination in each plane on only as many of a source's working links as the destination has in that plane, so the spray's round robin divides each destination's cells among the planes by capacity. The row format, the reach table and the link choice are unchanged.
     - model ``test_rows_name_each_destination_by_plane_capacity``; ``spray`` unit ``test_plane_capacity_shares``; top ``plane_capacity``; ``make perf`` (the ``plane`` cases, where the uniform ones still count gap timeouts while both adapters are receive-limited, and pass at 0.75 of line rate)
   * - R6
     - high
     - Sixty-four VOQs each sent one packet and went quiet. Each kept up to 31 units of idle credit plus its 144-unit overdraft allowance, the budget was used up for good, and after that no empty VOQ held credit, so the 48-cycle ingress latency held only on a fresh system.
     - A VOQ quiet for ``IDLE_FORFEIT`` refresh periods with no open packet forfeits C − E by advancing E and Q to C, so its next status settles the flow. An enqueue between the read of E and the write of the forfeit cancels it, and a dormant VOQ sends its group every ``IDLE_FORFEIT`` periods, which repeats a lost status.
     - ``req`` unit ``dormancy_boundary``, ``dormancy_consecutive_visits``, ``forfeit_races``, ``forfeit_status_repeated`` and ``no_forfeit_while_open``; ``isched`` credit cases ``forfeit_surplus_returned``, ``forfeit_enqueue_race`` and ``forfeit_then_credit_in_flight``; ``esched`` credit cases ``credit_idle_never_returned``, ``credit_forfeit_status_lost`` and ``credit_forfeit_races``; ``make model`` (``cx_no_forfeit``, ``cx_forfeit_no_repeat``). Top ``idle_credit_reclaimed`` (64 VOQs each send one packet and go quiet, then a new VOQ holds credit and meets the ingress latency).
   * - R7
     - medium
     - The idle budget was checked against a sum about six cycles old. Sixteen flows whose last grants fell in consecutive cycles under a budget of 400 units left eight of them with idle credit, 1,344 units.
     - Each grant's idle credit joins the sum the cycle after its decision and the previous cycle's grant is taken off the headroom, so no grant raises the sum above the budget. Only adoption after a destination reset or a ``FLOW`` write can.
     - ``esched`` unit ``idle_budget_many_flows`` (``IDLE_PEAK`` within ``IDLE_BUDGET``)
   * - R8
     - medium
     - Two credits sent 300 cycles apart were both lost. The resend rule kept only the newest send time once a second credit followed within a refresh period, so the first loss was not resent until a period after the second credit.
     - The resend rule follows the oldest credit not yet shown and its own grant time, so a lost credit is resent on its own age however many credits followed it (O5 gives the rule).
     - ``esched`` unit ``resend_limits`` and ``resend_after_two_lost_credits``
   * - I1
     - critical
     - As synthesized, a RAM wrapper passed the macro output straight to ``rdata``. That output is undefined after a cycle without a read and changes on a single-port write, while the behavioural model holds the last word read. The ingress buffer's pointer copies and data banks, the egress buffer's pointer copies and output stage, and the link receive FIFO read the word later, so their unit tests failed on the synthesized wrappers.
     - The macro form of both wrappers keeps the last word read in a register and returns it in every cycle that does not follow a read.
     - ``lib`` unit ``test_ram_synth_read_data_held`` and ``test_ram_synth_held_across_write``; ``dv/unit/lib/units_as_synthesized.py`` with the ``ibuf``, ``ebuf``, ``link`` and ``req`` unit tests (outside CI)
   * - I2
     - high
     - Sixteen sources granted in consecutive cycles while the control lane was held. The credit cell queue of eight stopped taking statuses and picks with four entries free, but the open cell, the entries leaving the flow table and up to three picks or statuses in flight could still push five, so one credit cell was overwritten.
     - The queue stops taking work while more than three cells are queued, and a checker asserts that no push meets a full queue.
     - ``esched`` unit ``cell_queue_under_backpressure``
   * - I3
     - high
     - No view of the register file says what a read returns when it meets a write of the same row, while the behavioural model returns the old word. The admission count tables of the ingress buffer are read every cycle and written in the same cycle at the same queue, and the append copy of the egress list tails was read and written at the appended list on every append. With such reads made random, packets were dropped at admission and a flow was linked behind a wrong tail.
     - The admission counts forward the word written in the cycle of the read. The tail copy is written a cycle after its append, and an append behind the previous append to the same list takes that flow from a register without a read.
     - ``ibuf`` unit ``test_ibuf_admission`` and ``esched`` list ``test_esched_list`` at full size, run by ``dv/unit/lib/units_as_synthesized.py --collision unknown`` (outside CI)
   * - C1
     - high
     - A port earned 1.66 cut tokens a refresh period with every grant cut at the budget. Flows A and B asked for 4 units every period and flow C for 4 units once, with their statuses arriving in that order 10 cycles apart. A held pick took C off its list until its next status, by which time A and B had taken the tokens again, so C waited without bound.
     - A held flow goes to the back of its list and its port makes no further pick until it holds a token again. The held flows of a port take its tokens in list order. A first form that let a waiting port pick again at a full balance bounced held flows every few cycles and held off the status intake, so that ``uniform-200-up`` of ``make perf`` delivered 0.169 with 260 gap timeouts at A.
     - ``esched`` unit ``held_flow_takes_its_turn`` and ``cut_grants_follow_tokens``; model self-test ``test_held_cut_grants_take_tokens_in_turn``
   * - C2
     - medium
     - A status taken in the cycle in which a grant writes the same flow might read the old G, charge nothing for the idle credit it shows spent and leave up to 31 units uncharged.
     - Nothing was changed in the RTL, because the flow banks already forward a write to a read of the same row in the same cycle, so such a status reads the new G. ``doc/credit.rst`` now states this.
     - ``esched`` unit ``charge_status_beside_grant`` (the status moved from before the grant's decision to eight cycles after it)
   * - C3
     - medium
     - A listed flow adopted R behind G (R 10 and G 30 units past the base) before its pick. An unsigned R − G would have charged the pick a whole credit and raised G to 52 units of idle credit.
     - Nothing was changed in the RTL, because a pick whose R is not newer than its G fails the grant check and returns its whole credit. ``doc/credit.rst`` now states it.
     - ``esched`` unit ``pick_after_adoption_behind``
   * - C4
     - medium
     - ``CONTROL.enable`` was cleared in the cycle of a cut decision. The shaper cleared the port's cut tokens, so the cut grant one cycle later found none and the checker's cut token assertion fired.
     - The cut tokens are kept while the port is stopped. The balance is still held at 0, which ``doc/credit.rst`` now states.
     - ``esched`` unit ``cut_token_kept_over_stop``
   * - C5
     - medium
     - The interface specification promised a port's shaped rate with unicast packets from 193 bytes, but ``m_axis`` carries one packet a beat, so a single port carries 128.5 bytes a cycle with 257-byte packets and 200 with 200-byte packets.
     - ``doc/interface.rst`` (Port shaping) gives the ``m_axis`` limit and the egress occupancy while ``port_full`` holds a port back. No design change.
     - top ``credit_small_packet_line_rate`` at the reduced build's line rate, below the ``m_axis`` limit. Top ``odd_packets_one_port`` and ``odd_packets_shared_output``: 257-byte packets with ``m_axis_tready`` high every other cycle, so that ``m_axis`` carries 64.08 bytes a cycle, below the line rate. One port shaped at the line rate and two ports at half of it each carry 1.000 of that limit (the two 385,500 bytes each over 12,000 cycles) with no loss or drop. Top ``odd_packets_from_reset``: the same load from the first cycle after bring-up, while every reorder context holds its first cells for ``SKEW_HOLD``. It found 80 ``ADMIT_DROPS`` because the queue counts behind ``port_full`` miss the held cells, and it passes since ``afa_ebuf`` sets every ``port_full`` bit at ``FULL_LEVEL`` (``doc/egress.rst``, Sizing the buffer level)
   * - C6
     - medium
     - A ``FLOW`` entry named port 2 for packets whose system port named port 5. Port 5 received the rounding returns that port 2 paid for.
     - ``doc/credit.rst`` and ``doc/registers.rst`` require the ``FLOW`` entry to name the port that the source's ``SYSPORT`` entry gives its packets. No mismatch is counted.
     - none, a configuration rule
   * - C7
     - medium
     - A source core reset left its flow with 500 credits requested. Until the empty VOQ sends its first status of the new session, at its first dormant visit, the destination grants against the old R and charges every grant, which the source ignores.
     - Nothing was changed. The loss is the same as under the whole-credit rule and ends at the adoption. Unsynchronizing the flows of a source on its epoch change is left open.
     - ``esched`` unit ``stale_request_after_source_reset`` (212 stale credits against 212.6 earned, none after the adoption); top ``stale_grants_after_core_reset`` (B sends 19 stale credits against 18.7 earned, all with A's old session and ignored by A, until A's first status of the new session 9.16 refresh periods after A leaves reset)
   * - C8
     - medium
     - A faulty source that ignores C sent 2,000 units beyond G. The destination charged them only when the status showed them, after the data had arrived, and held them outside the ``IDLE_BUDGET`` bound.
     - ``afa_ebuf`` refuses a unicast packet whose flow has taken its grants since its adoption and ``POLICE_START``, counted in ``POLICE_DROPS`` (``doc/interface.rst``, Data beyond credit, and ``doc/egress.rst``, Admission by flow credit).
     - ``esched`` unit ``source_ignores_credit``: a status 2,000 units past G is charged the 28 spent idle units and granted as a request in 63 credits, and ``IDLE_TOTAL`` never counts it. Top ``source_ignores_credit_at_egress``: peer 2 sends a burst beyond its credit to B, which refuses what passes its grants and ``POLICE_START`` and grants the rest as a request. Top ``source_ignores_credit_toward_a``: peer 2 floods A with 7,112 units beyond its credit, A refuses 276 of its 334 packets (``POLICE_DROPS`` 276, ``ADMIT_DROPS`` 0) and holds at most 66 of its 512 buffers, and B and peer 3 lose nothing and carry 37.9 bytes a cycle over the flood and the 3,000 cycles after it against 36.6 before it
   * - C9
     - high
     - No ``make perf`` result was given for the rule with cut tokens, so the bound on credit entries and the control load rested on arithmetic only.
     - ``doc/credit.rst`` (Credit entries) gives the measured case. The first form of the held-flow fix of C1 failed it and was replaced.
     - ``make perf PERF_CASES=uniform-200-up``: 0.989 with no loss, control share 0.114 and 0.110; ``hotspot-200-up``: 0.902 (0.755 toward the hot spot) with no loss; ``credit-16-lowflows``: 0.974 with no loss; ``permutation-200-up``: 0.868 with no loss; ``uniform-mix-up``: 1.025 with no loss
   * - C10
     - medium
     - The credit protocol section said that the unused part of a credit returns two cycles after the pick, while the balance shows it four cycles after the pick. It did not give the floor of the balance, gave the cut grant bound as tokens plus three where the RTL keeps to tokens plus two, gave 0.28 as the largest rounding return where 193-byte packets return 0.33 of a credit per credit, and gave the earlier model time limit and variant count. The sum of the status charges was 11 bits wide whatever the lane count.
     - ``doc/credit.rst`` now gives each figure as the RTL and ``model/Makefile`` have it, and the width of the charge sum follows the lane count.
     - ``esched`` unit charge tests and ``make model`` for the figures they measure. ``esched`` unit ``balance_debt_after_status_charge`` (first grant 398 cycles after 48 credits of debt, 392 expected) and ``balance_floor_after_restored_idle`` (1,031 cycles after 40,000 units charged, 1,026 expected at the floor). ``refund_usable_five_cycles_after_pick`` (grant decisions 5, 4 and 1 cycles apart, where the Shaper charge section had said four cycles, which gives 4, 4 and 2. The refund passes the grant register and the balance adjust register, so the section now gives five) and ``balance_debt_one_entry`` (one status entry charged in full, 98 credits of debt, where the charge lane had stopped at 255 units)
   * - C11
     - medium
     - The model checks of the shaper charge compare each charge with the formula that computed it, and nothing checks the balance, the refund timing, the returns, the tokens or the floor against an independent count.
     - The ``esched`` unit charge tests compare the credits that a heavy flow receives with what the port earns less the charges worked out from R and G, and check the returns against the packet lengths. A scoreboard in the ``esched`` testbench rebuilds each port's balance every cycle.
     - ``esched`` unit ``charge_request_one_unit`` to ``charge_idle_spent_at_budget``, ``charge_interval_bound`` and ``charge_returns_rounding``. The shaper scoreboard of ``dv/unit/ebuf/esched_scoreboard.py`` rebuilds each port's balance and cut tokens every cycle in every ``esched`` unit test and checks each grant against them, and ``esched`` unit ``scoreboard_mixed_load`` exercises it on four ports
   * - C12
     - medium
     - Worked cases of lost and reordered statuses and credits, a destination reset, the forfeit, the legal overdraft, the counter wrap, 26 idle starts at the budget and requests of 1, 32 and 33 units all kept the bounds. A 33-unit request at the budget needs a cut token for its last unit.
     - No change. The 33-unit request at the budget is tested.
     - ``esched`` unit ``charge_request_one_credit_and_unit_at_budget`` and ``idle_starts_26_at_budget`` (26 flows hold 4,472 units at an ``IDLE_BUDGET`` of 4,608 and the 27th is cut, all 26 start idle in one cycle 4,446 units beyond their requests, ``IDLE_PEAK`` 4,472). The requests of 1, 32 and 33 units are ``charge_request_one_unit``, ``charge_request_one_credit`` and ``charge_request_one_credit_and_unit``
   * - C13
     - medium
     - A queued resend leaves only in a cycle in which no grant is in its write stage, and the head of the status intake waits while the resend queue holds two bundles, so a run of picks in every cycle stops the intake for as long as the run lasts. At full size, 32 ports sharing ``m_axis`` (``SHAPER_RATE`` 256) have each kept two credits and eight cut tokens through a quiet spell, the idle budget is used up, and a few hundred flows of a few sources each ask for a few units. Every grant is then a cut grant that returns most of its credit, so the ports pick in every cycle for about 500 cycles (256 stored tokens and 0.5 tokens a cycle earned), and the grants pack into few credit cells, so the cell queue keeps room. Statuses taken in cycles c and c + 1 each decide a resend. From cycle c + 4 the resend queue holds two bundles and the head of the intake queue waits. The intake queue is full eight cells later and the status queue of ``afa_rxarb`` 32 cells after that, and at 0.5 status cells a cycle about 200 statuses are dropped and counted in ``STATUS_QUEUE_DROPS`` before the run ends. A held pick or a pick that grants nothing also keeps the resends waiting, although it puts no entry in the cell.
     - The resend queue holds six bundles, and no grant is picked while two of them wait, so a cycle without a grant entry follows within two cycles. A resend also leaves beside a held pick or one that grants nothing, and the cell builder takes the resend then, because the flow table passes a grant to it only when the grant has an entry. The intake waits only while three or more bundles wait, which needs the credit cell queue to stay full.
     - ``esched`` unit ``resends_beside_grant_run``: four ports at the highest rate with ``IDLE_BUDGET`` 0 make 590 grant decisions in 600 cycles, every grant cut, and two statuses each decide eight resends. Each credit is sent again once within 40 cycles of its status and ``status_ready`` never falls. On a copy with the earlier rule the first resend left 527 cycles after its status
   * - C14
     - high
     - The measured table under Credit entries in ``doc/credit.rst`` is of the rule with one cut token a credit (its 0.755 toward the hot spot is the figure that the section now gives for one token), and no ``make perf`` result is given for four tokens a credit. Recomputed for 200-byte packets, a port may now issue 4 cut grants, 1 full grant and 0.28 grants from returns per credit earned, 5.28 entries against 2.28. In the worst case each entry is a credit cell of 5 words beside 10.24 data cells of 14 words, so credit cells can take 26.4 of 169.8 link words (0.156) against 11.4 of 154.8 (0.074) with one token, on links whose control share is already about 0.23 in ``control-256-spread``. The section's figure of at most five credit cells beside each ten data cells leaves out the returns, which make it 5.16.
     - The five cases were run with four tokens a credit, with ``hotspot-200-plane`` and ``-spread``, and the table under Credit entries now gives delivery, the control share and the share of cycles in XOFF at both adapters beside the one-token figures. The sent control share of A rises from 0.114 to 0.161 in ``uniform-200-up`` and from 0.110 to 0.148 in ``hotspot-200-up``, status and credit cells together, and every case delivers as much as or more than with one token, so the token rate is kept and no cap on control load was added. The section now gives 5.2 credit cells beside each ten data cells.
     - ``make perf PERF_CASES=uniform-200-up,hotspot-200-up,hotspot-200-plane,hotspot-200-spread,credit-16-lowflows,permutation-200-up,uniform-mix-up`` at 17f92ce, one case at a time: 0.994, 0.992, 0.997, 0.995, 0.982, 0.990 and 1.030, with no loss. ``esched`` unit ``credit_entries_follow_credits`` checks the bound on entries
   * - C15
     - medium
     - The control queues were added for the gap-timeout losses at 256 adapters with failed links (B4, ``control-256-spread``), but no ``make perf`` result of the merged change is given for ``control-64-spread`` or ``control-256-spread``. The lanes and queue depths in the receive arbiter section of ``doc/link.rst`` rest on 0.76 and 0.95 control cells a cycle, measured before the change with one cut token a credit. With four tokens and uniform traffic, A may receive up to 0.61 credit cells a cycle for its own sending at 800 Gb/s (5.28 entries per credit at 0.115 credits a cycle) against 0.26 with one token, before any status cell. The perf test now reports any drop at a full control queue as a problem, so whether these cases pass, and whether they still lose packets to gap timeouts, is not shown.
     - Run the cases on the merged change and give, in the receive arbiter section, the control cells a cycle, the queue peaks and drops, the share of cycles in XOFF and the gap timeouts at A and B. Size the status and credit queues from the measured peaks if either drops.
     - ``make perf`` at 5d98d9d: ``control-256-spread`` 0.986 with no loss and no gap timeout (0.652 and 91 packets lost before), the links of A held by its own XOFF in at most 1.3 percent of the window and those of B in 10 to 22 percent, 0.836 and 0.843 control cells taken a cycle, status queue peak 31 of 32 with 14 and 32 status cells dropped in the window, so the case still fails on the drops; ``control-64-spread`` 1.033; ``uniform-mix-spread`` 1.029. The status queue was not resized
   * - C16
     - low
     - Three figures of the change do not match the RTL. The receive arbiter section of ``doc/link.rst`` says that a control cell taken by its lane in one cycle reaches its reader two cycles later at the earliest. Taken in cycle t, it is written to its queue in t + 1 and moved to the output register at the end of t + 2, so the reader sees it in t + 3. The same section gives at most 12 of 25 reachability cells still queued when the lanes have taken the last. With the reader taking one a cycle from its output register, the queue holds 14 then, which leaves 2 of its 16 places and not 4. The three drop registers of window 6 in ``doc/registers.rst`` give no access type, where every other count of the window is marked as a counter.
     - Give three cycles and 14 cells in ``doc/link.rst``, and mark ``STATUS_QUEUE_DROPS``, ``CREDIT_QUEUE_DROPS`` and ``REACH_QUEUE_DROPS`` as counters. No design change.
     - ``dv/unit/rxarb/rxarb_model.py`` gives both figures: a status cell taken in cycle 0 is presented in cycle 3, and 25 reachability cells taken at once with the reader always ready peak at 14 with no drop. ``test_rxarb`` compares the RTL with that model
   * - S1
     - high
     - A source idle-starts 144-unit packets on three VOQs toward a port that earns nothing while it is full, so it stands 429 units past its grants, and its next packet, to another port and fully within its credit, meets a balance of about −394 against an allowance of −288 and is refused. One source can hold idle starts on up to 256 VOQs toward one destination, 36,864 units, more than the whole egress buffer.
     - The balance is kept per flow, where an idle start overdraws by less than one maximum packet (``doc/credit.rst``, Start rule), and a packet starts while the flow's balance is above 0. The idle starts on other flows do not touch the flow of the next packet.
     - ``ebuf`` unit ``police_idle_starts_on_three_flows``: with ``POLICE_START`` 0, three flows holding 8 units each idle-start 144-unit packets and a packet within its credit to another port follows, all admitted, and the next two packets of a flow at −136 are refused (3 refusals, as the model gives)
   * - S2
     - high
     - After a core reset of the destination each flow adopts G := C from its first status and no grant is reported, so a source that spends 31 units of idle credit on each of 11 VOQs within its credit is refused at the eleventh packet, and the deficit stays.
     - Reset clears every flow's flags, so a flow is unchecked until it adopts a status, and the adoption starts its balance at ``POLICE_START`` (288), which covers the credit the source holds unspent at the adoption.
     - ``ebuf`` unit ``police_after_destination_reset``: 20 packets before the adoption unchecked, 11 flows each spend 31 units after it with no grant, and the flow that keeps sending is refused after 9 more packets of 31 units, as the model gives. Top ``destination_reset_under_load``: A's core resets under 485 packets from B and peers 2 and 3, 128 flows adopt, ``POLICE_DROPS`` 0, ``ADMIT_DROPS`` 0, and no packet offered after A runs again is lost
   * - S3
     - high
     - A source that resets while 286 units past its grants leaves a deficit that no later grant covers, so its next idle start after the reset is refused.
     - The status of the new session is adopted, and the adoption starts the flow afresh at ``POLICE_START``. The source's quiet time lets its cells of the old session arrive first.
     - ``ebuf`` unit ``police_source_reset_in_deficit``: a flow 128 units past its credit has two packets refused, and after the adoption two of three maximum packets are admitted, as the model gives
   * - S4
     - medium
     - Grants that a source never uses (forfeited idle credit, lost cells) raise its balance up to the whole buffer, so a source that later ignores its credit takes the buffer unchecked.
     - The balance of a flow never rises above ``POLICE_CEILING``, by default the buffers above ``RESERVE`` in units. A flow with unused grants can still send up to the ceiling beyond its credit once, because the destination cannot tell unused grants from credit in flight or cells held in ``afa_reorder``.
     - ``ebuf`` unit ``police_unused_grants_capped``: 3,200 unused units count as a ceiling of 400, 17 packets of 24 units are admitted and 7 refused, as the model gives, and a flow beside it within its credit loses nothing
   * - S5
     - medium
     - A packet is checked only at its first cell, so an admitted packet that runs on past 36 cells without an end holds every buffer it takes until its end arrives.
     - The release stage frees an open packet at its 37th cell, with that cell, and counts it in ``POISON_DROPS``. The admission charges the flow for 36 cells at most.
     - ``ebuf`` unit ``police_open_packet_cut``: all 512 buffers free after 38 cells of a 40-cell packet, ``POISON_DROPS`` 4 for four such packets, and the flow charged 144 units for each
   * - H1
     - medium
     - A walk step carried by an arrival of its context takes one to three lanes. A context that fills its gap in order at one cell a cycle with the walk seven numbers ahead leaves the walk one lane a step, so a walk of eight steps of four becomes up to 31 steps.
     - The bound is stated in sequence numbers: a walk looks up at most 32, and an unhindered walk covers at least one a cycle. The reorder unit tests allow 32 cycles for each further gap.
     - ``reorder`` unit ``gap_skip_four_places`` and ``gap_skip_many_places`` (last held cell 1,736 and 1,814 cycles after the oldest arrival at ``SIZE_SMALL``, within the per-skip allowance)
   * - H2
     - medium
     - A drain that stops at a gap shortly before the timeout, with the first held cell past it outside the lookup and the runs, starts a walk, and the skip then waits for the walk even though the drain did not release the oldest held cell.
     - The guide states the case: a drain that stops less than one walk before the timeout (two when it released the oldest held cell) can delay the decision to the end of those walks.
     - ``reorder`` unit ``gap_skip_far_after_drain`` (the drain stops about 25 cycles before the timeout, last held cell 1,718 cycles after its arrival at ``SIZE_SMALL``, limit 1,723)
   * - H3
     - medium
     - The decision bound leaves out the held cells that a skip releases ahead of a cell. With 1,000 held cells between two gaps, the second gap is skipped about 1,000 cycles after the first.
     - The guide states that held cells released ahead of a cell leave at one a cycle.
     - ``reorder`` unit ``gap_skip_many_places``; the case itself has no test
   * - H4
     - low
     - The guide said five lost cells in four gaps cost one gap timeout, while ``GAP_TIMEOUTS`` counts one per gap skipped.
     - The row and the interface specification say that the gaps wait for the timeout once and count four.
     - ``reorder`` unit ``gap_skip_several`` (``GAP_TIMEOUTS`` 4, as the model counts)
   * - H5
     - low
     - Nothing said that a tag change clears the maps, so a walk of a new tag could jump to a block marked by cells of the old tag.
     - The guide states that a new tag starts with both maps clear, as the design does.
     - ``reorder`` unit ``peer_reset_overtake`` and ``peer_reset_burst`` reset contexts that hold cells; no test walks a new tag across blocks marked by the old one
   * - H6
     - medium
     - The timer bound is counted in cycles in which the engine can take an operation. While eight purge walks of up to 1,024 steps fill the follow-on queue of a slice, no cycle counts, so a gap timeout can wait for thousands of cycles.
     - Nothing was changed. The case needs eight peer resets in one slice with cells held near the window edge, and the README lists it among the known issues.
     - none
