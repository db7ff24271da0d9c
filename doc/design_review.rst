=============
Design review
=============

The plan of the architecture was reviewed against the requirements before
design work started, and later changes of the architecture were reviewed as
well. Each review worked concrete cases through the design, among them
requests meeting on one rule or queue, full queues, errors at the limits
and the cycle budgets. Each fault found is listed below with its failing
case, its severity, the fix now in the design and the test or run that
covers it, or the part left uncovered. DR-1 to DR-10 come from the review
of the first plan, DR-11 to DR-15 from the review of the revised plan, and
DR-16 to DR-20 from the review of the design changes for paced input,
overload and counter lane sharing. DR-21 and DR-22 come from the review of
two later changes, the pipelined kick search and the grouped action write
data with the early ternary slice request. That review found no fault, so
their rows give the cases worked through, the reason no fix is needed and
the tests that cover the changes. DR-23 to DR-27 come from the review of
release 2.0, the 512-bit key and the programmable parser. A test is named
as ``testbench/test``.
The known-issues list says which named tests do not pass.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - Input beyond line-rate spacing backs up a port's key FIFO. A frame
       dropped as late still has its key looked up, so the next frame takes
       its result and every later frame is shifted until reset. The retired
       sequence also stops, so later deletes never complete.
     - high
     - Key, result and frame completion carry the port's frame sequence
       number. The delay-line head discards stale results and every frame
       retires its number, delivered or dropped.
     - ``fce_nic/late_burst``
   * - DR-2
     - A modify writes the action in one free cycle and the priority in a
       later one. Frames looked up in between get the old priority with the
       new action, a rule that never existed.
     - high
     - Updates ride keyless slots, and a command writes its action from
       the same slot as its match change, at the stage where keys read the
       action. Every command has one commit point.
     - ``lookup/modify_mix``
   * - DR-3
     - The lookup variant fed a key every cycle reads every table every
       cycle. Inserts never write, the command FIFO fills, and statistics
       reads and aging scans never start.
     - high
     - The key input has a ready, held low one cycle in three by default.
       The RESERVE register sets the reservation, and with 0 the user must
       leave idle cycles.
     - ``fce_lookup/reserve_updates``
   * - DR-4
     - With frame counter updates every third cycle and a fixed
       read-to-write distance, other counter operations find almost no
       free read and write pair. An aging pass grows about twentyfold and a
       STATS_READ waits over 100 cycles.
     - high
     - Counter reads start on even cycles and writes land on odd cycles. A
       frame update waits at most one cycle. After three hits in a row a
       lane gives its next slot to a waiting host operation or aging
       visit, so a visit starts within 8 cycles. A pass then ends within
       11 x RULE_IDS cycles at any load, which is argued, not proved. The
       worst pass measured takes 10.0 x RULE_IDS (``age/pass_load`` at the
       maximum point, ``make test``).
     - ``fce_nic/stats_under_load``, ``age/pass_load``,
       ``stats/side_bound``
   * - DR-5
     - In the lookup variant a lane chosen by cycle parity puts keys on
       every even cycle all in lane 0, at its full capacity, so host reads,
       clears and scans never start.
     - high
     - The lane toggles on every hit and skips a lane whose slot goes to
       a waiting side operation.
     - ``fce_lookup/lane_toggle``, ``fce_lookup/accept_rate``,
       ``stats/side_bound_single``
   * - DR-6
     - A retried insert of an installed key rewrites its action and zeroes
       its live counters before returning EXISTS. An insert that returns
       FULL leaves an active idle timer that later reports a rule that was
       never installed.
     - medium
     - The insert first checks for the key and secures a place. Counters,
       idle timer, match entry and action are written only after, and a
       failing status changes nothing.
     - ``exact_path/insert_exists``, ``exact_path/insert_full``,
       ``fce_lookup/spec_refused_insert``, ``fce_nic/spec_idle_timers``
   * - DR-7
     - Rewriting the valid ternary slot of the only rule for a flow
       invalidates it for the whole column rewrite, about 750 cycles, and
       its frames miss.
     - medium
     - TCAM_WRITE accepts only an invalid slot (BUSY otherwise).
       TCAM_MODIFY changes priority, action and timeout without a rewrite.
       A match change is written into a free slot that retires the old one
       at its commit point.
     - ``tcam_path/write_busy``, ``fce_nic/tcam_retire_hitless``
   * - DR-8
     - A TCAM_WRITE with a retire slot completes at once. The host reuses
       the retired rule ID for an exact insert, and frames that hit the
       retired slot just before read the new action and count into the
       cleared counters.
     - medium
     - Every command that takes a rule out of the tables, TCAM_WRITE with
       a retire slot included, completes only after drain.
     - ``fce_nic/retire_reuse``
   * - DR-9
     - With a 256-beat output FIFO and every admission reserving 145
       beats, the frame after a 9,216-byte frame finds 115 beats free and
       is dropped as output-full with the sink ready.
     - medium
     - The output FIFO has 512 beats. A cut-through frame is admitted
       against its known length plus one beat for a push, and only a
       store-and-forward frame reserves the maximum frame.
     - ``fce_nic/jumbo``
   * - DR-10
     - Both ports miss in the same cycle and their two records need two
       writes per cycle into one FIFO, so one is lost although both buckets
       hold tokens.
     - medium
     - Each port builds its records in its own FIFO and a round-robin
       merge forwards whole records. The two buckets together are limited
       to the stream's one beat per cycle.
     - ``fce_nic/exc_both_ports``
   * - DR-11
     - A frame longer than 9,216 bytes would fill the output FIFO beyond
       the maximum-frame reservation, overrunning it or blocking the port.
     - medium
     - An oversize frame is dropped whole at ingress at the beat that
       passes 9,216 bytes and counted in DROP_OVERSIZE. The rest of it up
       to tlast is discarded, so it never takes more than the maximum-frame
       room.
     - ``fce_nic/oversize``
   * - DR-12
     - Lengths counted with and without the FCS disagree between units, so
       60- and 61-byte frames could be dropped as runts and byte counters
       differ by four per frame.
     - medium
     - Every length and byte counter is in stream bytes without the FCS. A
       runt is shorter than 60 bytes, so 60- and 61-byte frames are
       classified.
     - ``ingress/runt_limits``
   * - DR-13
     - Closely spaced one-beat frames on one port, each with a VLAN push,
       leave the editor more beats than arrive and overflow the path to
       the editor or the counter operations.
     - medium
     - An elastic FIFO sits before each editor and a frame-op FIFO before
       each counter lane. A frame that finds either without room is dropped
       whole as late before its completion is raised.
     - ``fce_nic/push_burst``
   * - DR-14
     - A burst of exception records within the bucket's burst is refused
       because a three-beat record buffer per port holds one record only.
     - medium
     - Each port has a record FIFO that holds a full token burst of 8
       records, so records within the burst are never refused for room.
     - ``fce_nic/exc_burst``
   * - DR-15
     - A completion posted between the driver's queue read and its write
       clearing a latched completion interrupt is left without an
       interrupt.
     - medium
     - The completion-ready and event-ready causes follow queue occupancy
       and cannot be cleared by a write. Only error causes are latched and
       cleared by writing one, and a new error in the clearing cycle wins.
     - ``ctrl/irq``
   * - DR-16
     - Side operations take only the lane slots that hits leave. In the
       lookup variant with RESERVE = 0, or a nic port sending a frame
       operation in every slot, a lane never finishes an aging pass or a
       STATS_READ.
     - high
     - A lane that has issued three hits in a row gives its next slot to a
       waiting host operation or visit. Hits keep three of every four
       slots, 0.375 operation per cycle against 0.331 at line rate.
     - ``age/pass_load``, ``stats/frame_room``,
       ``fce_lookup/reserve_updates``
   * - DR-17
     - A MAC pacing beats at wire speed delivers the second beat up to 3
       cycles after the first. A frame whose headers end in that beat gets
       its key 2 cycles past the budget and is dropped as late within line
       rate.
     - high
     - The rx timing rules of the specification bound every beat's
       arrival. The key budget is 7 cycles and the delay line hands a frame
       to the editor 2 cycles later, for a constant latency of 43 cycles.
     - ``ingress/paced``, ``key_arb/paced_mixed_a``, ``edit/paced``,
       ``fce_nic/line_rate_paced``
   * - DR-18
     - Under sustained frame-operation backpressure from the counter unit
       a late frame's result waits in the result FIFO for room for its
       discard operation, and the result FIFO overflows.
     - high
     - Every result leaves when its frame is due, or at once when its
       frame has passed. Discard operations owed are counted and sent in
       free slots, and from 8 owed the port's frames are dropped as late
       and its keys are shed.
     - ``edit/fop_overload``, ``fce_nic/overload``
   * - DR-19
     - Under input beyond line rate a 4-key queue per port in the key
       arbiter holds keys past the result deadline, so almost every frame
       goes late.
     - medium
     - The arbiter keeps one key per port, which covers two ports within
       line rate and keeps every issued key inside the budget.
     - ``fce_nic/overload``, ``key_arb/direct_shed``
   * - DR-20
     - A TCAM_WRITE whose retire slot is already invalid would disarm the
       rule ID that slot last held, which may belong to a live rule.
     - medium
     - The write completes OK and drains as before, and only a valid
       retire slot is disarmed.
     - ``tcam_path/retire_invalid``
   * - DR-21
     - No failing case was found in the kick search that reads levels 1 to
       3 back to back and tests each child against a full flag per bucket.
       The cases worked through were the flags against the table after
       reset, the sweep and every kind of row write, a search started with
       a write of the previous command in flight, reads that return after
       a find, the fetch of the found bucket, a path that meets a bucket
       twice in one half, a child equal to the other probed bucket, a read
       issued in the cycle its predecessor is granted, a reset during a
       search, and the minimum and maximum points.
     - none
     - None needed. The flags change only with the engine's own row
       writes, at the stage and with the data that the bank takes, and a
       command starts only with no slot in flight, so a search never meets
       a table write. The assertions search_fetch_has_room,
       search_start_with_rows_in_flight, fill_other_bank and
       cuckoo_wdata_held check this in every run.
     - ``exact_path/full_time``, ``exact_path/insert_load``,
       ``exact_path/stash_full_kick_fail``, ``exact_path/kick_churn``,
       ``exact_path/reset_mid``, ``exact_path/table_fill``, each with
       search_path_check, relocation_check and fill_flag_check bound in and
       every OK insert after a kick search held to the insert bound, and
       ``make formal`` (formal/cuckoo_search)
   * - DR-22
     - No failing case was found in the action RAM write data registered
       per group of 4,096 actions, or in the ternary slice request
       registered a cycle ahead from the next key's half. The cases worked
       through were a write into each group at the minimum (1 group),
       default (9) and maximum (33) points, the group of each tile row
       against that of its addresses, the action held from the write stage
       to the RAM write, a hit and a slot write in one cycle, the first
       cycle after reset, back-to-back commands, a walker cycle without an
       access, a walk started under a search, and the 4-bit slice point.
     - none
     - None needed. A command's action stays on its input until its last
       slot has left the action stage, and a hit never shares an action
       RAM cycle with a slot. The registered request equals the search of
       its cycle outside reset, and a walker cycle without an access reads
       only its own row, whose match vector no key takes. The assertions
       write_action_held, ram_key_and_slot, slice_search_announced and
       slice_direct_on_search check this in every run.
     - ``ram/random``, ``ram_asap7/random``, ``lookup/random_mixed``,
       ``lookup/modify_mix``, ``tcam_path/atomic_update``,
       ``tcam_path/update_worst``, ``tcam_path/reset_mid``, and
       ``make formal`` (formal/tcam)
   * - DR-23
     - With one tag, IPv6 and a 72-byte hop-by-hop header, UDP sits at
       byte 130, so the step that decides on VXLAN cannot run before beat 2
       is usable at t + 6. Ten steps from t + 1 and a cycle of extraction
       put the key at t + 15 and PASS_LATENCY at 51, and a result taken
       after t + 35 overruns the 32-entry delay line.
     - high
     - A fixed pipeline of ten parse stages (t + 1 to t + 10), each running
       its step only when the step's bytes are usable by the latest beat
       times of the stream rules, so the key does not depend on the pacing.
       The key is extracted at t + 11 from offsets kept during the stages
       and leaves at t + 12. A frame not finished by the last stage gets
       parse_incomplete. The delay line is 64 beats, and PASS_LATENCY is
       48.
     - ``fce_nic/must_parse`` (every listed frame kind, back to back and
       paced, latency 48), ``fce_nic/parse_limits`` (eleventh stage,
       header past the window), ``fce_nic/line_rate_v6``,
       ``ingress/paced`` and the other ingress tests, and
       ``parse_model/keys`` against scapy
   * - DR-24
     - The step's loop (lookahead select at a variable offset, 64 ternary
       compares, first-match select, next state and offset) was estimated
       at 2.5 to 3.5 ns against 2,222 ps. At two cycles a step the
       eight-step frame ends at t + 17.
     - high
     - One step is synthesized alone at the slow corner before the parser
       is built, and the stage and table sizes and the folding of the next
       state's configuration into the transition entry follow from its
       slack.
     - ``make -C syn synth-one RUN=inv_parse_step:inv_fce_nic.f:default``,
       alone and with the L2 step (implementation document, section 5.6).
       The synthesis of inv_ingress with the ten stages has not finished
       (known issues)
   * - DR-25
     - With port 1 idle, a graph commit that waits for each port's next
       frame never completes. Under traffic, ports switch while a frame
       started under the old graph is still in its later steps, and a host
       write to the freed copy changes what those steps read. TPID values
       outside the graph change mid-frame the same way.
     - high
     - A frame takes the graph copy that is active in the cycle of its
       first beat and keeps it to its last step. Both ports take a new
       graph in the cycle in which the commit's write response rises,
       whether idle, between frames or inside a frame. The commit completes
       when the last frame of the old copy has left the last stage, shadow
       writes and a second commit before that get SLVERR, and the TPID
       values are part of the graph (specification, section 3.4).
     - ``fce_nic/commit_traffic``, ``fce_nic/commit_idle``,
       ``fce_nic/commit_pending_write``, ``fce_nic/commit_reset`` and the
       parse_graph unit tests (``parse_graph/commit_busy``,
       ``parse_graph/flip_cycle``)
   * - DR-26
     - With IPv6 and VXLAN in the reset graph, a frame to UDP port 4789
       gets its inner headers in the key, so a release 1.0 rule on its
       outer fields never hits again. With IPv4 in bits 127:96 of the
       address, a ternary rule on 38.0.0.0/8 without eth_type also matches
       IPv6 2600::/8.
     - medium
     - IPv4 addresses are carried in IPv4-mapped form (specification,
       section 3.1), built in the 512-bit key. Both graph copies reset to
       the release 1.0 graph, and the IPv6 and VXLAN graph is given in the
       specification (section 3.6) for the driver to commit.
     - ``fce_nic/dr26_families``, ``fce_lookup/family_split``,
       ``fce_nic/family_split_nic``, ``parse_model/release1`` and every
       release 1.0 test of the nic on the reset graph
   * - DR-27
     - A VXLAN frame with inner TCP port 80 matches "l4_dst 80, set l4_dst
       8080", and the editor rewrites the outer UDP port 4789, so the
       frame is no longer VXLAN and the inner port is unchanged. A TTL
       decrement drops a tunneled frame on its outer hop limit.
     - medium
     - On a tunneled frame the L2 edits act on the outer Ethernet header,
       and an action with an L3 or L4 edit sends the frame to the host
       with its key and its own exception reason (TUNNEL_EDIT), counted in
       EDIT_HOST.
     - ``fce_nic/dr27_tunnel_edits``, ``fce_nic/rewrite_v6`` (scapy cases
       checked by tshark with ``make rewrite``), ``edit/tunnel``
