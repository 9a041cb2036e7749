czf_unpack
==========

czf_unpack turns each group of every user's report into angle beats for czf_givens. On a group
token it walks users 0 to U-1 in order and, for each, the descriptor pairs of its layout, one pair
a cycle with no gap between users. A pair is descriptor entries ``2j`` and ``2j+1``. It reads the
pair's bits from the report buffer, splits them into the two fields and sends the angle fields as
10-bit angle indices. Skip fields only move the bit position. Every user's last pair leaves as a
beat with ``user_last``, even when it holds no angle.

The unit also tells czf_jobctl whether the next group can start (``cfg.grp_data_ready``) and hands
the words of finished groups back to czf_rdma.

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

The beat of pair ``n`` leaves at ``T + 10 + n`` if it holds an angle or ends its user. The first
pair of user 0 therefore leaves at ``T + 10``, and the last beat of the group at
``T + 9 + sum over u of ceil(FIELDS(u) / 2)``, at most ``T + 9 + P``. The dispatch check keeps that
sum within ``P``, so a token that comes ``P`` cycles after the previous one is taken in the cycle
of the previous group's last pair, and the pairs stay back to back.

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
``(2k + 1) << (7 - b)``. Row, column and the ψ flag come from the entry. Entry ``2j+1`` of the
last pair of a layout with an odd field count is not a field and is ignored.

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
sequencer, the stage valid flags, the release counts and the ready flag. A token before the setup
is refused by the checker. The ready flag also waits for ``report.part_valid``.

Checker
-------

czf_unpack_check is bound into czf_unpack and asserts:

* a token comes only inside a job, with ``cfg.grp_data_ready`` and the partition valid, and never
  while the previous group still has pairs to send;
* ``cfg.grp_data_ready`` does not fall without a token, a start or a flush;
* beats name users of the job in order, each user once a group, ending with its ``user_last``;
* angle indices are not zero, ψ indices lie in the first quarter, φ codes are at most 9 bits and ψ
  codes at most 7, and no entry of type 3 is used;
* buffer reads stay inside the user's slice;
* released words never decrease within a job and never pass the written words.
