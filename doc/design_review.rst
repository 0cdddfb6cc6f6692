=====================================
Nanning-RDMA Design Review Findings
=====================================

1. Method
=========

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan. They worked concrete cases through it (requests
that meet on one state, full queues, errors and resets in mid-operation) and
recomputed its budgets, and reported only faults they could show. A second
review of the revised plan found the cases DR-16 to DR-21, a review of the
changes made after the first build found DR-22 to DR-26, and a review of the
per-packet pacing, fence, grant order and ACK timer changes found DR-27 to
DR-32. Every finding was fixed in the plan before the RTL was written or
changed, except where the table says otherwise. The RTL follows DR-27 to
DR-32, with the deviations the table gives.

2. Findings
===========

The findings, their fixes and the test or run that covers each are listed
below. A test marked *planned* does not exist yet. A named test may exist
and still fail: the known-issues list in the README names every failing or
planned test and every case that is still open.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A doorbell (pi 38) arrives while the QP's grant is in flight. The
       scheduler records it but does not queue the granted QP again, and the
       requester returns "SQ empty", so WQE 37 is never sent.
     - High (hang)
     - The grant carries the producer index and its return the fetch index.
       The scheduler queues the QP again whenever they differ.
     - ``dr01_doorbell_during_grant``
   * - DR-02
     - With max_rd_atomic 1, Read 36 completes while the grant that reported
       the Read limit is returning, so the wake is lost.
     - High (hang)
     - Credits are taken from ``nr_rtx``, whose one pipeline sets the
       credit-wait flag and sends the wake. The scheduler takes a wake before
       or after the return.
     - ``dr02_credit_wake_race``, ``nr_rtx`` unit test
   * - DR-03
     - A 70,000-byte Read at PMTU 1024 has 69 responses, but the responder
       advances its expected PSN by one, so the next request draws a
       sequence-error NAK.
     - High
     - PMTU is copied into the responder slices. The expected PSN advances by
       the response count.
     - ``read_basic``, ``nr_rsp`` unit test
   * - DR-04
     - A read response placed at VA 0x10000f3c crosses a page and a 4 KB
       boundary. One translation serves both pages and the burst crosses
       4 KB.
     - High (corruption)
     - ``nr_mpt`` cuts pieces at the page size and 4 KB. ``nr_dma`` splits at
       4 KB and uses ``WSTRB`` for unaligned writes.
     - ``write_unaligned_pages``, host memory model assertions
   * - DR-05
     - No RQ doorbell path reaches ``nr_rsp``, so every Send gets an RNR NAK.
       A direct slice write would also race the pipeline.
     - High (hang)
     - RQ doorbells take the context lookup and enter the ``nr_rsp`` pipeline
       as operations.
     - ``send_basic``, ``nr_rsp`` unit test
   * - DR-06
     - 1,024 QPs each with a region: a 256-entry key cache misses on every
       packet and an in-order translation queue stalls for 480 cycles per
       miss.
     - High (target)
     - 4,096 keys on chip. Non-blocking translation with 16 misses in flight,
       hits under misses, eight page entries per line.
     - ``perf_small_writes`` (known issue), ``xlat_thrash``
   * - DR-07
     - max_sge 8 gives a 256-byte stride. Reading whole WQEs costs 4 beats per
       64-byte Write, so the small-write target needs 5 cycles per packet.
     - High (target)
     - The first 64 bytes of each WQE are read, and the rest only when the
       SGE count needs it.
     - ``perf_small_writes``
   * - DR-08
     - At PMTU 4096 under load the frame on the wire, packets queued behind
       the round robin and 100 records popped before the restart exceed 680
       cycles from NAK to retransmission.
     - High (target)
     - Retransmission lane below ACK/NAK, parallel SGE prefix compare,
       restart queue in ``nr_mpt`` and reserved read credits. The measured
       case is stated.
     - ``perf_nak_restart``
   * - DR-09
     - The ASAP7 macros have one port, but the streaming buffers need a write
       and a read every beat, so only half the bus rate is reachable.
     - High (target)
     - Streaming buffers two beats wide with alternating read and write.
       Slice RAMs banked or forwarded.
     - ``perf_write_4k``, ``nr_rsp`` unit test
   * - DR-10
     - MODIFY to Error while an RNR timer is armed with rnr_retry 7: the timer
       fires on a freed record and WQEs not yet fetched get no flush CQE.
     - High (hang)
     - State copied into the requester slices. An ordered Error sequence
       cancels timers, stops grants, bumps the epoch and fetches the rest of
       the SQ in flush mode.
     - ``rnr_infinite_modify_error``
   * - DR-11
     - One read response is lost. Each later response is a new gap, so the QP
       restarts 63 times and fails after one loss. A duplicated NAK restarts
       twice.
     - High
     - Restart-pending flag and PSN. Out-of-order responses and repeated NAKs
       are dropped until progress at the restart PSN.
     - ``nr_rtx`` unit test, ``read_nak_mid_response``, ``loss_random``
   * - DR-12
     - A slot is reused after a cancelled 4-second ACK timer. The new QP's
       67 ms timer stays in the old level-3 bucket and fires far too late.
     - High (hang)
     - Doubly linked buckets. An arm earlier than the linked entry's bucket
       unlinks and relinks it, but only while the wheel cursor has not yet
       reached that bucket.
     - ``nr_tmr`` unit test (slot reuse), ``nr_tmr`` proof harness
   * - DR-13
     - A duplicated FetchAdd arrives right behind the original. Its ring read
       overtakes the original's ring write on AXI.
     - High (double execution)
     - The ring read of a duplicate Atomic is issued only once the QP's last
       new Read or Atomic allocated before it has been freed, which needs
       that entry's ring write response. Ring reads follow ring writes.
     - ``atomic_dup_after_later``, ``nr_rdat`` unit cases (ring, duplicate
       Atomics beside another QP) with the ring-order monitor
   * - DR-14
     - Eight QPs of one set loop on RNR NAKs and pin every way. A doorbell and
       a command for a ninth QP block the queues ahead of the driver's
       MODIFY to Error.
     - High (deadlock)
     - Doorbells in a pinned set go to the host image and a pending map.
       Commands that cannot get a way complete with BUSY.
     - ``nr_ctx`` unit test, ``cache_churn``
   * - DR-15
     - ack_timeout 31 is legal, but one tick register cannot span it and also
       time a 10 us RNR backoff.
     - Medium
     - One wheel and tick per kind, deadlines as wide as the largest table
       value, re-linking at the top level.
     - ``nr_tmr`` unit test
   * - DR-16
     - DEREG_MR completes while a page walk under the key is in flight. The
       walk returns after the drop, installs the old translation, and a later
       key on the same entry reaches the freed page.
     - High (corruption)
     - The key is invalidated first, walks under it are waited for and
       dropped, then the translations are dropped, ``nr_dma`` drains the
       host accesses counted under the old epoch, and the command completes.
       Every answer carries its epoch, so a piece that a client holds across
       the epoch change is counted until its access completes.
     - ``nr_mpt`` proof (``dereg_after_walks``, ``dereg_after_drain``),
       ``dereg_during_walk``, ``dereg_in_flight``, ``dereg_reuse_va``,
       ``dereg_queued_writes``
   * - DR-17
     - While restart-pending is set, the RNR NAK for the retransmitted PSN is
       dropped, so a QP with rnr_retry 7 fails after its ordinary retries.
     - High
     - Only repeated sequence-error NAKs are dropped while a restart is
       pending. RNR and fatal NAKs are processed and end it.
     - ``nr_rtx`` unit test, rumur retry model
   * - DR-18
     - Two engines whose cache sets are pinned by requester work drop each
       other's requests, so healthy QPs exhaust their retries on a lossless
       link.
     - High (deadlock)
     - Requester work may pin at most seven ways of a set. The last way
       serves inbound requests. A doorbell that would give requester work to
       the last free way of a resident set is deferred like one that misses.
     - ``nr_ctx`` unit test (resident-set phases), ``dr18_pinned_set``
   * - DR-19
     - Nothing limits the PSNs outstanding. Three 1 GiB Reads at PMTU 256
       span three quarters of the PSN space, so a reissued Read is classed as
       out of sequence.
     - High
     - A message that would take the PSNs outstanding past 2^23 is held back
       and woken on acknowledgement progress.
     - rumur retry model, ``nr_rtx`` unit test
   * - DR-20
     - 1,024 QPs in endless RNR retry hold every tracker record, so no other
       QP can send.
     - High (deadlock)
     - An RNR NAK releases the records and SGEs of the NAKed message and
       every later one, keeps the SQ index and first PSN of the NAKed
       message in the slice, and the WQEs are fetched again after the
       backoff.
     - ``nr_rtx`` unit test (RNR forever, pool low),
       ``rnr_record_starvation``
   * - DR-21
     - A context writeback overwrites the alternate path, which only the host
       image holds, so a later migration installs a bad path.
     - High
     - Every writeback leaves bytes 128 to 191 unwritten through ``WSTRB``.
       Only ``MODIFY_QP`` with ``ALT_PATH`` writes them.
     - ``nr_ctx`` unit test
   * - DR-22
     - With infinite RNR retry, WRs 37 to 39 are on the wire and 37 draws an
       RNR NAK. The records are released but the fetch index stays at 40, so
       a move to Error during the backoff flushes from 40 and WRs 37 to 39
       never complete, and after the backoff the QP is never granted again.
     - High (lost completions, hang)
     - At the NAK ``nr_req`` bumps its epoch and rewinds its fetch index and
       next PSN to the NAKed WR. The grant returns with an RNR-wait reason
       that parks the QP until the RNR timer expires. Error or an exhausted
       count flushes from the saved index, with ``RNR_RETRY_EXC_ERR`` first
       when the count ran out.
     - ``nr_rtx`` unit test (RNR forever, RNR exhaust), ``rnr_retry``,
       ``rnr_infinite_modify_error``, ``rnr_flush_in_flight``,
       ``rnr_exhausted_in_flight``, rumur retry model
   * - DR-23
     - Packet X+1, already in flight after an RNR NAK at X, draws a
       sequence-error NAK during the backoff and costs a retry, and a
       duplicated RNR NAK is counted twice.
     - High (wrong retry count)
     - While the RNR wait is set, ACKs, read responses, sequence-error NAKs
       and repeated RNR NAKs of the QP are dropped uncounted. Only a fatal
       NAK or a move to Error acts.
     - ``nr_rtx`` unit test (RNR wait, RNR exhaust),
       ``dr23_rnr_duplicate_nak``, ``dr23_rnr_sequence_nak``, rumur
       variants ``retry_rnr_naks`` and ``retry_rnr_timer``
   * - DR-24
     - Eight 64 KB Reads at PMTU 4096 from a VA 0x40 past a 4 KB boundary.
       Reservations per host read fill the response buffer with first
       pieces, and every Read waits for room that only a departing packet
       frees.
     - High (deadlock)
     - Host reads are cut at response packet boundaries too, the beats of a
       whole packet are reserved at once and freed on departure or discard,
       and the buffer holds 40 KB.
     - ``nr_rdat`` unit test (DR-24 case), ``dr24_read_reservation``,
       ``dr24_read_posted``
   * - DR-25
     - A coalesced ACK for PSN 105 leaves, then the payload write of PSN 100
       returns SLVERR. The requester has already completed the WR.
     - High (silent data loss)
     - A packet is acknowledged only when its payload writes and those of
       every earlier packet of the QP have their write responses. A write
       error draws a remote operational error NAK.
     - ``nr_rsp`` unit test (``write_error_case``),
       ``dr25_write_error_after_ack``, rumur variant
       ``pipe_ack_before_write``
   * - DR-26
     - A context writeback returns SLVERR after the slot is refilled, and a
       move to Error reloads the stale image and writes flush CQEs for WRs
       that already completed. A fetch error fills the slices with bad data.
     - High (duplicate or misdirected CQEs)
     - A fetch error frees the way and miss entry, drops parked
       descriptors, fails a waiting command and raises a QP error event. A
       writeback error keeps the slot resident and pinned and raises a
       device-fatal event.
     - ``nr_ctx`` unit test (host error phases), ``ctx_fetch_error``,
       ``ctx_writeback_error``
   * - DR-27
     - A paced QP has one 70,000-byte Write at PMTU 1024 posted. The grant
       returns after one packet with the fetch index equal to the producer
       index, so the scheduler never queues the QP again and every later
       packet waits for an ACK timeout. SQD cannot tell a message boundary
       from a paced return.
     - High (hang, false error)
     - The paced return carries a message-in-progress bit. The scheduler
       puts the QP back through the calendar while the bit is set, and SQD
       stops grants only at a return with the bit clear.
     - ``static_rate_pacing``, ``dr27_paced_message`` (a 70,000-byte
       Write at PMTU 1024 with a move to SQD after its first packet). The
       RTL resumes a paced message by reading its WQE again from host
       memory rather than its record from ``nr_rtx``, and a go-back-N
       restart inside the message resends it to its end without pacing
   * - DR-28
     - A paced QP waits in the calendar without a grant when an RNR NAK
       releases its records. Its bucket comes due and it resends at once,
       so a finite RNR count is used up in microseconds. A doorbell during
       the backoff does the same, and a fenced WR waits forever behind a
       released Read.
     - High (wrong retry count, deadlock)
     - The rewind sets an RNR-park flag in the scheduler slice on the
       ordered wake path. Calendar, doorbells and wakes are ignored until
       the RNR timer expires, and released Reads and Atomics leave the
       outstanding count. The RTL carries the park on the grant-return
       path (a return that ends no grant) instead of the ordered wake path.
     - ``dr28_rnr_park`` (doorbell during the backoff, paced QP waiting
       for its rate at the NAK). The fence behind a released Read is
       *planned*.
   * - DR-29
     - A 67 ms ACK timer sits at level 2 while Read responses keep moving
       its deadline. At the bucket's drain the entry falls to lower levels
       with time still to go and fires early, so the long Read restarts.
       Records of a paced message not yet sent also kept the timer running
       between packets.
     - Medium (spurious restarts)
     - A drained entry whose deadline lies past its bucket is linked again
       by its remaining time. The timer runs only while a sent PSN is
       unacknowledged.
     - ``ack_timer_long_read``, ``read_cut_timeout``, ``nr_rtx`` unit
       test (ACK timer, stale expiry), ``nr_tmr`` unit test (moving
       deadlines)
   * - DR-30
     - QP B holds a four-packet grant when QP A's restart is granted. Grant
       order holds A's first retransmitted packet behind B's packets, about
       850 cycles against the NAK budget of 680.
     - Medium (target)
     - Retransmissions are exempt from grant order and use the
       retransmission lane, and a retransmit-pending QP is granted ahead of
       the DRR lists.
     - ``perf_nak_restart`` (one QP alone). The case with a competing
       multi-packet grant is *planned*.
   * - DR-31
     - A paced QP idles for longer than half its time counter's period. The
       modulo compare reads its old next eligible time as far in the future,
       and the QP cycles through the calendar for up to seconds.
     - Medium (stall)
     - An eligible bit in the slice, kept through writeback and fill, and
       the time compared only while the bit is clear.
     - *planned* (formal proof of the pacing block at a reduced counter
       width). The passed bit is built, with a sweep whose period is
       reasoned in the ``nr_sched`` datasheet. It is not written back, so a
       refilled QP starts eligible.
   * - DR-32
     - Path migration writes the alternate path into ``nr_pkt`` only, so
       the QP keeps the failed path's static rate and SL in the scheduler.
     - Low
     - Migration also writes the rate and SL into the ``nr_sched`` slice and
       moves the slot to the new SL's list.
     - *planned* (``path_migration`` with a different SL and rate on the
       alternate path, checked in the scheduler). The migration MODIFY
       already carries the AV mask to the ``nr_sched`` slice, and the move
       of a listed QP is built.

3. Faults found in the build
============================

The faults below were found by the top-level tests after the units were
integrated, not by a review. Each was fixed in the RTL, and the test that
found it covers it.

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - Failing case
     - Fix
     - Covered by
   * - A full record allocation response queue in ``nr_rtx`` held every
       tracker source, while ``nr_req`` took no response until its gather
       lane had room, and the lane waited for sent reports that ``nr_rtx``
       no longer took (deadlock).
     - Each source waits only for room in the queues it pushes, and sent
       reports of other slots pass a loop that waits for room. ``nr_req``
       takes record responses at once into a queue sized to its requests.
     - ``perf_write_4k``, ``nr_rtx`` unit test (responses held)
   * - ``nr_rtx_place`` took a translation answer only after the SGE walk
       of its job had ended, but the walk needed room in a translation queue
       that ``nr_mpt`` stopped draining while the answer waited (deadlock).
     - The job enters the answer stage when its walk starts, so every
       issued translation has a place for its answer.
     - ``loss_random`` seed 6, ``nr_rtx`` unit test (walk answers)
   * - ``nr_req`` wrote Error into its own slice row with an error record, so
       the internal QP-error job of ``nr_cmd`` read the QP back as Error and
       ended without the modify. The WRs behind never flushed.
     - ``nr_cmd`` keeps a moved-to-Error bit per QP. A job on a QP read back
       as Error without the bit sends the modify, and only the modify that
       sets the bit raises the QP error event.
     - ``gather_read_error``, ``wqe_read_error``, ``page_table_error``,
       ``lkey_error``
   * - ``nr_rdat`` took a new Read only when its fetch stage had room, and
       the fetch stage held each 64 KB Read for its 16 packets, so the
       receive path of the responder backed up and dropped requests.
     - Accepted Reads wait in an intake RAM at their pool index, and the
       fetch stage reads them from there.
     - ``perf_read_64k``
   * - ``nr_ctx`` held every command behind an RX response that waited for
       room on its output.
     - A lookup issues only once a place on its output queue is reserved.
     - ``nr_ctx`` assertions on reserved places, ``rnr_record_starvation``
   * - With several record requests of one QP in flight, a request behind a
       refused one could be accepted once a record freed, which breaks PSN
       order.
     - ``nr_rtx`` refuses a request whose first PSN is not the slice's next
       PSN, until ``nr_req`` sends the refused WQE again.
     - ``nr_req`` assertion ``later_request_refused``
   * - A go-back-N resend that waits for a host read longer than the ACK
       timeout drew a second timeout before it left, so a retry was counted
       without a resend on the wire.
     - The first packet of the resend starts the ACK timer again.
     - ``path_migration``

