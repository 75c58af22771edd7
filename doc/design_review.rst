Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and saw only the requirements and the plan. A second review of the plan
followed. Each finding below gives the failing case, its severity, the fix now
in the specification or design, and the test or run that covers it. A test
named here that does not exist yet, or that fails, is marked so and stands in
the known-issues list of the README.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-01
     - A read waiting for REQ credits suppresses idle flits, so acks and
       credit returns never leave and the link deadlocks under symmetric
       read load.
     - high
     - Only a source that holds its credits may reserve. Idle flits are
       placed by the link layer in calendar positions with no reservation.
     - ``test_top.py::test_design_review_cases`` (``credit_starved_reads``)
   * - DR-02
     - A read completion spans flits N and N+1, N+1 fails CRC, and the tag is
       completed from the row's old contents.
     - high
     - A data-carrying completion reaches the completion tracker only after
       the flit with its last data unit is accepted and the row written.
     - ``test_xfr.py::test_packed_mix``,
       ``test_top.py::test_design_review_cases`` (``crc_error_on_completion_data``)
   * - DR-03
     - A time-sync message is stamped at pack time and then delayed behind a
       replay, so its timestamp is wrong.
     - high
     - Flits already scheduled leave on time, the replay follows them, and
       timing messages in replayed flits are ignored.
     - ``test_time.py::test_tsync_nak_scheduled``,
       ``test_link.py::test_link[test_random_errors]``,
       ``test_time.py::test_tsync_crc_replay``
   * - DR-04
     - GOs beyond a 64-entry receive tracker let a snoop pass its GO.
     - high
     - The receiver counts GOs unpacked before each snoop; the tracker stays
       on the transmit side.
     - ``test_coh_unit.py::test_order``,
       ``test_coh.py::test_dr04_snoop_behind_70_gos``,
       ``test_coh.py::test_ce8_snoop_overtakes_go``,
       ``test_coh.py::test_snoop_behind_go_no_credit``, checker
       ``a_snoop_count`` in ``gsl_coh_sva``; Murphi GO model (``make model``)
   * - DR-05
     - A remote atomic's read-modify-write loses a concurrent local update.
     - medium
     - Exclusive read and write pair with restart; unlocked only on a slave
       without exclusive support, as the specification states.
     - ``test_atomic.py::test_atomic[exclusive_failures]``,
       ``test_atomic.py::test_atomic[no_exclusive_support]``
   * - DR-06
     - A link reset flushes a write before its WLAST, and the remaining W
       beats are taken as the next write's data.
     - high
     - A flushed write's B waits for WLAST; W beats of accepted AWs are taken
       and discarded.
     - ``test_cpl.py::test_cpl[flush_write_last]``,
       ``test_top.py::test_design_review_cases`` (``link_reset_mid_write``)
   * - DR-07
     - A link reset on one side goes unnoticed by the other, which stays
       active while the first waits in the init handshake.
     - high
     - An init flit with ``seen`` clear after the init handshake raises a link
       reset; no sequence or ack fields before the bootstrap.
     - ``test_top.py::test_resets_and_timeouts`` (``link_reset_one_side``),
       ``test_top.py::test_resets_and_timeouts`` (``rst_one_side``),
       ``test_top.py::test_protocol_model_counterexamples`` (``ce1_stale_init``),
       ``test_top.py::test_protocol_model_counterexamples`` (``ce2_lost_closing_init``); Murphi link model
   * - DR-08
     - A reused tag matches a stale response after a timeout or a link reset.
     - medium
     - Timed-out tags are quarantined until their late response or a link
       reset, with a threshold that raises a link reset. Completer operations
       are marked dead at a link reset. See also R2-1.
     - ``test_cpl.py::test_cpl[timeout_late]``,
       ``test_cpl.py::test_cpl[quarantine_threshold]``,
       ``test_top.py::test_resets_and_timeouts`` (``tag_timeout``),
       ``test_top.py::test_full_size`` (``link_reset_all_tags``)
   * - DR-09
     - 16-byte slots give 88.2% of flit bandwidth before replay loss.
     - high
     - 8-byte units, 4-byte flit header, one-unit short header: 0.936 writes
       per flit time before replay.
     - ``test_top.py::test_throughput``
   * - DR-10
     - 128 DAT rows cap sustained writes at 55% over a 1 us loop.
     - high
     - DAT ingress of 256 rows; REQ and RSP of 256 entries.
     - ``test_perf.py::test_link_writes[200]``,
       ``test_top.py::test_throughput``
   * - DR-11
     - Credit returns rode only new sequenced flits, so a replay held them
       for up to 450 cycles.
     - high
     - Cumulative counts in a credit unit rewritten at every transmission, in
       idle flits and every protocol flit with a sequence number that is a
       multiple of 8.
     - ``test_top.py::test_link_layer`` (``replay_under_load``),
       ``test_top.py::test_link_layer`` (``crc_on_credit_unit``),
       ``test_top.py::test_protocol_model_counterexamples`` (``ce3_lost_credit_return``),
       ``test_link.py::test_link[test_credit_unit_crc]``
   * - DR-12
     - Back-to-back writes leave later and later, and reads in one flit reach
       ``m_axi`` at different latencies.
     - high
     - The AXI handshake completes only with a calendar reservation 14 cycles
       ahead; at most one read and one write or atomic end in a flit.
     - ``test_top.py::test_latency_figures``,
       ``test_xfr.py::test_packed_mix``
   * - DR-13
     - 2048-bit response rows need a holding register per open read when R
       beats interleave.
     - medium
     - Two 1024-bit arrays, one per beat, with a row for each completer read
       slot (128 at full size).
     - ``test_top.py::test_design_review_cases`` (``read_interleaved_memory``)
   * - DR-14
     - Four atomic completions with data in one flit need four row writes in
       two cycles.
     - medium
     - Data-carrying atomic completions count under the one
       data-completion-per-flit cap.
     - ``test_xfr.py::test_packed_mix``, ``test_top.py::test_local_errors_and_atomics`` (``atomics``)
   * - DR-15
     - Time-sync rounding exceeds one cycle over a one-interval rate
       baseline.
     - medium
     - Rate over the longest power-of-two baseline, agreement measured with
       interpolation, numerical model before the RTL.
     - ``dv/model/test_timemodel.py``,
       ``test_time.py::test_sync_agreement``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R2-1
     - Through a switch, only the requester's link resets. Its tag is reused,
       and the completer, whose link did not reset, sends the old response,
       which completes the new request. Two link resets during one slow access
       also return a single epoch bit to its old value.
     - high
     - Tags outstanding or quarantined at a link reset are held for
       ``RESET_QUAR`` x 256 cycles. Completers drop responses older than
       ``RESP_LIFETIME`` x 256 cycles. Completer operations in flight at a
       link reset are marked dead, with no epoch compare.
     - ``test_switch.py::test_stale_response``,
       ``test_cpl.py::test_cpl[tag_hold]``,
       ``test_top.py::test_design_review_cases`` (``two_link_resets_slow_read``)
   * - R2-2
     - Flits already in the calendar overwrite unacknowledged replay entries
       once 256 flits are unacknowledged.
     - high
     - A flit counts against the replay buffer from the cycle it is scheduled,
       continuation flits included.
     - ``test_link.py::test_link[test_full_window]``,
       ``test_xfr.py::test_stop_gap_replay_limit``
   * - R2-3
     - Snoops sharing REQ credits with coherent requests that wait for them
       deadlock both sides.
     - high
     - Snoops ride their own SNP channel with their own credits and ingress
       queue. A bundle holds a GO or SRSP only while RSP credits cover it, so
       a snoop never waits on RSP credits either.
     - ``test_coh.py::test_snoop_deadlock_320``,
       ``test_coh.py::test_ce7_snoops_req_credits``; Murphi GO model
       (``make model``, CE-7)
   * - R2-4
     - A sender whose clock is 100 ppm faster overruns the receiver's elastic
       buffer, since the PCS has no ready.
     - medium
     - The transmitter leaves one flit slot empty in every 4,096.
     - ``test_top.py::test_clock_ppm``
