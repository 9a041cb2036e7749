czf_unpack
==========

czf_unpack turns each group of every user's report into angle beats for czf_givens. On a group token
it walks users 0 to U-1 in order and, for each, the descriptor pairs of its layout, one pair a cycle
with no gap between users. A pair is descriptor entries ``2j`` and ``2j+1``, and a layout of 128
entries has 64 pairs. It reads the pair's bits from the report buffer, splits them into the two
fields and sends the angle fields as 10-bit angle indices. Skip fields only move the bit position.
The group's first pair and every user's last pair leave as beats, the latter with ``user_last``,
even when they hold no angle.

The unit also tells czf_jobctl whether the next group can start (``cfg.grp_data_ready``) and hands
the words of finished groups back to czf_rdma. Before group 0 it runs the header step, which reads
each user's SNR codes from its report header and sends them to czf_gram on czf_snr_if.

Pipeline
--------

The group token is at cycle ``T``, and pair ``n`` counts the pairs of the group over all users
from 0.

.. list-table::
   :header-rows: 1
   :widths: 14 10 76

   * - cycle
     - stage
     - work
   * - ``T + 1 + n``
     - S
     - sequencer holds user and pair, descriptor read
   * - ``T + 2 + n``
     -
     - descriptor table latency (``DESC_LAT`` = 2)
   * - ``T + 3 + n``
     - D
     - entries, field widths, offset of the pair inside the group (a running sum that restarts at
       each user's first pair)
   * - ``T + 4 + n``
     - E
     - slice bit of the pair, word index counted from the report's first beat, the user's group
       start moved on at its last pair
   * - ``T + 5 + n``
     - F
     - word inside the slice, one wrap
   * - ``T + 6 + n``
     - G
     - next word, bank rows, whether each word has been written
   * - ``T + 7 + n``
     - H
     - buffer read of both banks, release at the user's last pair
   * - ``T + 8 + n``
     - I
     - 25-bit window from the two words (a field of up to 16 bits, then an angle of up to 9)
   * - ``T + 9 + n``
     - J
     - field split and angle indices
   * - ``T + 10 + n``
     -
     - beat on czf_angle_if

The beat of pair ``n`` leaves at ``T + 10 + n`` if it holds an angle, opens the group or ends its
user. czf_givens opens its group window at the group's first beat, so a layout that begins with skip
fields must not delay that beat. The first pair of user 0 therefore always leaves at ``T + 10``, and
the last beat of the group at ``T + 9 + sum over u of ceil(FIELDS(u) / 2)``, at most ``T + 9 + P``.
The dispatch check keeps that sum within ``P``, so a token that comes ``P`` cycles after the
previous one is taken in the cycle of the previous group's last pair, and the pairs stay back to
back.

Bit addressing
--------------

For each user we keep the start of its current group twice: as a bit inside its slice
(``ring_start``) and as a bit counted from the report's first beat (``abs_start``). Both start at
``8o + HEADER_BITS`` and move by ``GROUP_BITS`` at the user's last pair. The next values are formed
ahead in two registered stages, so that the move takes effect in the same edge and the next
group's first pair of the same user, one cycle later, sees it.

A pair at offset ``f`` in its group starts at slice bit ``ring_start + f``, which never passes the
slice end by a whole slice, so one subtraction wraps it. The pair's low word and the next word
are read from the even and odd banks together. A word is read only when czf_rdma has written it
(its index is below ``level``). A layout keeps its fields inside ``GROUP_BITS``, and every word of
the group was written before the token, so a word that is not read is never needed. A layout whose
fields run past ``GROUP_BITS`` gets whatever its slice held there.

Angles
------

A φ field of width ``b`` and code ``k`` becomes ``(2k + 1) << (9 - b)`` and a ψ field
``(2k + 1) << (7 - b)``. The column and the ψ flag come from the entry, and the row from its bits
9:7. Entry ``2j+1`` of the last pair of a layout with an odd field count is not a field and is
ignored.

The row on czf_angle_if is the entry's whole 4-bit row, so rows 8 to 15 of a job of 9 to 16
antennas reach czf_givens unchanged. The descriptor table refuses other rows on write (φ rows
above 14, a φ column above its row, a ψ column at or above its row). An entry with a row at or
above Nt names an angle outside its user's ``(Nt, Nc)``, and the specification leaves that user's
weights undefined and no other user's.

Header step
-----------

czf_jobctl gives the header token (``cfg.hdr_valid``) once a job, as soon as group 0 is ready for
every user. Each user's header lies in front of its group 0, so every word that holds a code has
been written by then. Nothing is released before group 0's last pair, so none has been given back
either. The step runs in every job, so that MMSE and plain jobs share one path and one timing.

The header token is at cycle ``H``, and user ``u`` counts from 0.

.. list-table::
   :header-rows: 1
   :widths: 14 10 76

   * - cycle
     - stage
     - work
   * - ``H + 1 + u``
     - HS
     - header sequencer holds the user, word of its first code, bank rows of that word and the next
   * - ``H + 2 + u``
     - HR
     - buffer read of both banks, through the same read registers as stage H
   * - ``H + 3 + u``
     - HC
     - 32-bit window at the code's bit, codes of the user's streams
   * - ``H + 4 + u``
     -
     - item on czf_snr_if
   * - ``H + 4 + U``
     -
     - ``cfg.hdr_done`` rises

The first code of user ``u`` starts at report bit ``8o + SNR_POS``, which is at most 1,143, so
it lies in word 0 to 8 and the codes of a user end in word 9 at the latest. A slice holds at least
32 words, so these never wrap. Both words are read only if they have been written, as for a pair.
A code that straddles two words is cut from the pair of words like a field.

In mode 1 the code in the low 8 bits goes to every stream of the user, and in mode 2 stream ``n``
takes bits ``8n + 7`` to ``8n``. Codes of streams at or above ``Nc(u)`` are sent as zero. In a job
without the MMSE bit, or an SU job, the buffer is not read and every code is zero. Each item
carries the row of the user's first stream (``first_stream(u)``), its stream count and ``last`` on
user ``U - 1``. ``cfg.hdr_done`` rises in the cycle after the last item and stays high until the
next ``cfg.start`` or ``cfg.flush``.

At the contract limit the beat that completes group 0 lands 578 cycles after ``cfg.start``
(czf_rdma note, section Timing), the header token follows at 582 and group 0's slot is at 639. With eight
users ``cfg.hdr_done`` rises at 594, 45 cycles before the slot, so the header step never delays
group 0 under the contract.

The header reads and the pair reads share the read registers. The header step has ended before
group 0's token, and pair reads start seven cycles after a token, so the two never meet.

Ready flag and release
----------------------

``ready_end(u)`` is the last bit of the next group of user ``u``, set at setup and moved by
``GROUP_BITS`` on each token. A registered compare per user (``level > ready_end >> 7``) and a
registered AND of the job's users give ``cfg.grp_data_ready``. Report data only grows, so the flag
never falls between tokens. It is held low for two cycles after a token or the setup, until the
compare has seen the new ``ready_end``, so it is valid from ``T + 3`` for the next group. A beat
that arrives in cycle ``b`` can raise the flag in cycle ``b + 4``.

At stage H of a user's last pair, ``freed(u)`` becomes the word that holds the start of the user's
next group. The words below it are no longer read, and the read of the last pair has left in the
same edge.

No buffer of this unit needs a Q. The only queue is the two-stage wait for the descriptor table,
whose length is its latency. The report buffer is sized in czf_rdma.

Setup, flush and reset
----------------------

The job's layouts, group sizes and starting positions are copied in the cycle after
``cfg.start``, when ``cfg.job`` is valid. ``cfg.start``, ``cfg.flush`` and reset clear the
sequencer, the stage valid flags, the release counts and the ready flag, and the header sequencer,
its stage flags, the item valid and ``cfg.hdr_done``. A flush in the middle of the header step
therefore leaves no item and no ``cfg.hdr_done`` behind. A token before the setup
is refused by the checker. The ready flag also waits for ``report.part_valid``.

Checker
-------

czf_unpack_check is bound into czf_unpack and asserts:

* a token comes only inside a job, with ``cfg.grp_data_ready`` and the partition valid, and never
  while the previous group still has pairs to send;
* ``cfg.grp_data_ready`` does not fall without a token, a start or a flush;
* beats name users of the job in order, each user once a group, ending with its ``user_last``,
  and the group's first beat, of user 0, leaves exactly 10 cycles after its token;
* angle indices are not zero, ψ indices lie in the first quarter, φ codes are at most 9 bits and ψ
  codes at most 7, and no entry of type 3 is used;
* φ rows are at most 14 with the column at most the row, and ψ columns lie below the row;
* every descriptor read names a pair whose first entry lies below the field count of its layout,
  which may reach 128;
* buffer reads stay inside the user's slice;
* released words never decrease within a job and never pass the written words;
* the header token comes once a job, inside the job, and the header reads never meet pair reads;
* the words that hold a user's codes are written when the header step reads them, and no word of
  any user is released before ``cfg.hdr_done``;
* no group token comes without ``cfg.hdr_done``;
* SNR items come only inside the header step, the first four cycles after the token and then back to
  back, with rows in increasing order from 0, each row of the job exactly once, the row and count
  of each user's streams, ``last`` exactly on the last user and nothing after it until the next
  job;
* codes are zero in a job that takes none and for streams at or above the user's count;
* ``cfg.hdr_done`` rises only in the cycle after the last item and holds until a start or a flush.

No property is judged in a reset cycle. The first beat's latency is not judged when any cycle from
the token to the beat has ``cfg.start`` or ``cfg.flush``, read through ``$sampled`` because a
disable condition is otherwise read at its current value, which at the clock edge already belongs
to the next cycle. The other properties that a start or a flush could cut name both in their own
terms.
