czf_seq
=======

czf_seq owns the two weight banks as far as their state goes. It checks every TX vector, keeps
the accepted ones in the pending queue, grants dispatch onto the shadow bank, commits a pending
vector on the PPDU-start tone and sends the control of every tone down the tone path, next to its
data. It is the only unit that changes a bank state.

The unit is split into three modules that czf_seq wires to its interfaces:

* czf_seq_txv, the TX-vector check pipeline;
* czf_seq_bank, the bank table with the bank records, the pending queue, the current PPDU
  configuration, the dispatch grant and the tone-map slot references;
* czf_seq_tone, the per-tone control pipeline from the input port to czf_wpair_if and
  czf_tone_if.

Events for the counters and fault bits of czf_regs (muted PPDU, tone out of range, saturated
tone, refused vector, dropped weight write) leave on czf_seqctl_if as one-cycle pulses, each
registered once in czf_seq.

TX-vector check
---------------

A vector presented in cycle ``t`` is answered in cycle ``t + 4`` (``TXV_LAT``), and one vector can
be presented every cycle. The pipeline has four register stages and no stall.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - cycle
     - register
     - work
   * - t
     - port
     - the vector counts as in flight for the grant and for releases
   * - t + 1
     - ``in_*``
     - fields, ``tsf`` and ``CSI_MAX_AGE`` registered
   * - t + 2
     - ``fmt_*``
     - format checks, prefix sums of ``nss``, duplicate job users, streams asked of each job user,
       and the oldest fresh TSF ``tsf - CSI_MAX_AGE`` with its borrow
   * - t + 3
     - ``lane_*``
     - input lane to PPDU user, job user and stream offset, and the STALE and MODE checks of the
       bank record, both as it stands and as a job that ends in t + 2 writes it
   * - t + 4
     - response
     - checks of a job that ends in t + 3, bank state of the response cycle, code priority,
       response registered at the end of t + 3; an accepted vector enters the queue at the end of
       t + 4

The response is decided in cycle ``t + 3`` from the bank state and pending count that will hold
in the response cycle, so the outputs are registered and still follow the specification. The
record checks are made a cycle earlier, in ``t + 2``, and registered. A job can write the record
at the end of ``t + 2``, so the checks are also made against ``job_meta`` in that cycle, and the
registered ``job_end`` selects. A job that ends in cycle ``t + 3`` has its record written only at
the clock edge, so for that case the response cycle checks ``job_meta`` directly. Both codes are
formed in full and ``job_end`` selects the code. This keeps the 64-bit TSF compares off the
``job_end`` path, because synthesis would otherwise share one compare between the record and
``job_meta`` and put the select in front of it.

The STALE check needs no subtraction after the record is known. We form the circular window
``[tsf - CSI_MAX_AGE, tsf]`` in cycle ``t + 1`` and test the bank TSF against both ends. When the
subtraction borrows, the window wraps and either compare suffices. The upper 32 bits of the window
start are formed for both borrows beside the lower 32 bits, so no carry crosses all 64 bits.

The lane map of an accepted vector is finished in the response cycle from the bank record (first
stream of each job user), because the record is then the one that the check used. Stream ``q`` of
PPDU user ``j`` lands on input lane ``start(j) + q`` and feeds column ``first(user(j)) + q``.

``txv_ant_mask`` is 16 bits, and so are the masks of the bank records, the pending vectors and the
current configuration. ``MALFORMED`` tests all 16 bits for zero, and ``MODE`` compares all 16 with
the record, so a vector whose mask differs from its bank's only in bits 15:8 is refused ``MODE``.
Every tone carries the 16-bit mask of its configuration to czf_tone.

Rules the specification leaves open:

* the STALE check uses ``tsf`` and ``CSI_MAX_AGE`` as sampled in the cycle of ``txv_valid``;
* a vector is in flight from its ``txv_valid`` cycle through its response cycle, both included.

Bank table
----------

Each bank has a state and a record (``bank_meta_t``, written on ``job_end`` with ``job_ok``). The
state changes at the clock edge, with this precedence when events meet in one cycle:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - event
     - change
   * - commit of a vector naming a ``READY`` bank
     - ``READY`` to ``USED``
   * - ``RELEASEb`` that is honoured
     - to ``EMPTY``
   * - ``job_end`` on the bank
     - ``READY`` when ``job_ok``, else ``EMPTY``
   * - dispatch grant
     - shadow to ``WRITING``

The events never meet on one bank except a grant and a release of the shadow in the same cycle.
The grant wins and the release is ignored. A release is ignored for the active bank, a
``WRITING`` bank, and a bank named by a pending vector or a check in flight.

The grant is given in the same cycle as ``disp_req`` when the shadow is ``EMPTY`` or ``USED``, no
pending vector and no check in flight names it, and no commit has swapped the banks in the last
``L`` cycles. It is combinational, because czf_jobctl may withdraw the request (abort) in any
cycle and must see the grant in the cycle that moves the shadow to ``WRITING``.

Pending queue and commit
------------------------

The queue has two entries (``TXV_QUEUE_DEPTH``), each a ``ppdu_cfg_t`` without shift plus the
bank's Ngroups. Within one cycle the queue is updated in this order:

#. the PPDU-start tone pops the head (as it stood at the start of the cycle);
#. ``CANCEL_COMMIT`` empties what is left;
#. the vector answered in this cycle, if accepted, is pushed.

A vector accepted in the cycle of a cancel is therefore kept, and a PPDU start in the cycle of a
cancel still takes the head.

The commit is decided in the cycle that the PPDU-start tone is on the input port. The head, with
``TONE_SHIFT`` of that cycle, becomes the current configuration, the tone takes it into stage 1,
and the active bank switches at the clock edge when the head names the shadow. With the queue
empty, the current configuration becomes muted and the ``ppdu_muted`` event is given. After reset
the current configuration is muted.

A ``ppdu_start`` marker on a beat with ``s_axis_tvalid`` low is ignored.

Tone-map slot references
------------------------

``slot_ref`` marks a slot while any of these names it:

* a ``READY`` or ``USED`` bank record;
* a job that ends with ``job_ok`` in this cycle (its bank turns ``READY`` at the edge);
* a pending vector;
* the current configuration, unless muted;
* a configuration replaced by a commit, for ``L`` cycles after that commit (one counter per slot,
  so commits in quick succession keep every replaced slot).

Every tone reads its map at stage 3, well within those ``L`` cycles. ``slot_ref`` is combinational
from registers, so a new reference locks the slot in the same cycle.

Tone control
------------

Every tone carries its configuration (``ppdu_cfg_t``) and its bank's Ngroups down the pipeline,
valid or not. Nothing stalls, and the stage of every step is fixed.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - stage
     - work
   * - 1
     - input register, commit and configuration select
   * - 2
     - tone index against the FFT size, ``tone_range`` event for a valid tone of a PPDU that is not
       muted
   * - 3
     - tone-map request on czf_tmap_if for a valid, unmuted tone in range
   * - 4, 5
     - tone-map read in czf_regs (``TMAP_LAT`` = 2)
   * - 6
     - tone-map entry registered
   * - 7
     - occupancy and group below Ngroups decide the weight read, the fraction is forced, request
       with ``rd_blend`` on czf_wread_if
   * - 8
     - data waits for the word pair (``WREAD_LAT`` = 3)
   * - 9
     - ``alpha`` on czf_wpair_if, one cycle ahead of the word pair (``ALPHA_LEAD`` = 1)
   * - 10
     - ``valid`` on czf_wpair_if, beside the word pair of czf_wmem
   * - 11
     - lane select, then czf_tone_if, beside the interpolated weights of czf_winterp

A tone whose weight word is not read is sent with ``zero`` set, and czf_tone outputs zero data for
it. The stages follow from the interface latencies:

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - parameter
     - definition
     - value
   * - ``SEQ_STAGES``
     - ``TONE_LAT - PRODUCT_LAT``
     - 11
   * - ``PAIR_STAGE``
     - ``SEQ_STAGES - INTERP_LAT``
     - 10
   * - ``ALPHA_STAGE``
     - ``PAIR_STAGE - ALPHA_LEAD``
     - 9
   * - ``REQUEST_STAGE``
     - ``PAIR_STAGE - WREAD_LAT``
     - 7

czf_seq_tone refuses to elaborate when the tone-map entry would arrive after the request stage,
when the pair stage does not lie between the request stage and czf_tone_if, or when the fraction
stage does not lie between the request stage and the pair stage.

Interpolation fraction
----------------------

The fraction is decided at the request stage from the registered tone-map entry. A tone that needs
a weight keeps the ``alpha`` of its entry when ``{1'b0, g} + 1 < Ngroups``, and every other tone
carries 0. The sum is formed in 11 bits, so group 1,023 gives 1,024 and is never taken as having a
next group. ``rd_blend`` is asserted with ``rd_en`` when the forced fraction is nonzero, and
czf_wmem then reads group ``g + 1`` as ``w1``. With ``rd_blend`` low, czf_wmem gives ``w0`` on both
outputs, so the word of group ``g + 1`` never reaches czf_winterp.

The forced fraction travels with the tone's control and is presented on czf_wpair_if at stage 9,
one cycle ahead of ``valid`` and the word pair. czf_winterp registers a copy of it for each
antenna row in stage 10, so that no single register drives the row muxes of all 256 parts, a
fan-out of 3,072 (see :doc:`winterp`).

We do not reset the control fields, only the valid bits. A tone that was in flight at a reset can
therefore reach the request stage with a fraction and its valid bit clear, so ``rd_blend`` is
gated by ``rd_en`` like the rest of the request.

The lane select moves each input lane to the W column that it feeds, so that the products in
czf_tone start from a register. The lane map of a PPDU is one-to-one from used lanes to columns,
so each column takes the OR of the lanes mapped to it, which is a plain mux. A column that no lane
feeds gets zero. The columns are registered in two equal copies, one for each antenna half of
czf_tone, so that a bit drives the product rows of eight antennas as in release 1.4.0 rather than
sixteen. The block that writes the copies carries ``keep``, because synthesis may otherwise join
equal registers.

The data delay line is sized by ``Q = (t2 - t1 + τ) / α`` (System-on-Chip Architectures, chapter
11, section 11.3.5 Queues). A tone is put on the line when the input register completes
(``t1 = 1``) and czf_tone takes it in cycle ``t2 = 11``. With ``τ = 1`` for a one-cycle stage and
one tone a cycle (``α = 1``), ``Q = (11 - 1 + 1) / 1 = 11`` registers of 256 data bits, which are
stages 1 to 11. The last of them holds the data in column order, in its two copies.

Checker
-------

czf_seq_check is bound into czf_seq and asserts:

* a response exactly ``TXV_LAT`` cycles after every vector and never otherwise, with the accept bit
  matching the code;
* an accepted vector has the FFT size and all 16 mask bits of the record of its bank in the
  response cycle;
* at most two pending vectors, packed from the head, each naming a ``READY`` or ``USED`` bank and
  carrying the mask of that bank's record;
* the active bank is never ``WRITING``, never loses its weights while active and changes only on a
  PPDU-start tone;
* every bank state change is one of the legal steps, and ``WRITING`` is entered only by a grant;
* a grant comes with a request, names the shadow in ``EMPTY`` or ``USED``, is not named by a
  pending vector and is not given within ``L`` cycles of a swap;
* ``job_end`` names a ``WRITING`` bank;
* every valid tone of a PPDU carries the configuration of its PPDU start, reaches czf_tone with
  the 16-bit mask of that configuration, and a multiplied tone has a one-to-one lane map;
* tones reach czf_wpair_if exactly ``PAIR_STAGE`` cycles and czf_tone_if exactly ``SEQ_STAGES``
  cycles after the port, tone-map reads and weight requests happen only at their stages, every
  tone-map read is from a locked slot, and a tone is multiplied exactly when a weight word was read
  for it;
* ``rd_blend`` is asserted only with ``rd_en``, never on the last group of the bank
  (``g + 1 >= Ngroups``), and exactly when the forced fraction is nonzero;
* the fraction on czf_wpair_if, taken ``ALPHA_LEAD`` cycles before the pair stage of its tone,
  equals the entry's ``alpha`` after forcing, computed in the checker from the tone-map data and
  Ngroups at the ports, and is 0 for every zeroed tone.
