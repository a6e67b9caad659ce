Instrument lookup and book
==========================

The lookup turns the 32-bit instrument ID of every message into a book slot
(0 to 1023). The book keeps the top of book per slot, marks instruments
stale, and fans each BBO out to up to four pair-table entries (pairs and
baskets) as a stream of pair updates for the estimator. Both units follow
the message stream token by token. They never stall it, and software
commands only take cycles that the stream does not need.

Instrument lookup
-----------------

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_tok_valid``, ``i_tok``
     - in
     - message stream
   * - ``o_res_valid``, ``o_res``
     - out
     - ``hit`` and ``slot``, ``LOOKUP_LAT`` cycles after each ID token
   * - ``i_cmd_valid``, ``i_cmd``, ``o_cmd_busy``, ``o_cmd_done``,
       ``o_cmd_result``
     - in, in, out, out, out
     - insert and delete commands (see `Commands`_)
   * - ``o_init_done``
     - out
     - the initialisation walk has finished
   * - ``o_stat_miss``
     - out
     - one-cycle pulse with every miss

Table
~~~~~

The table has two ways of 2,048 entries, each way in its own single-port
RAM (2,048 x 43 bits, eight 256 x 64 macros), and an 8-entry stash in flops.
An entry holds a valid bit, the key and the slot. Way ``w`` places key ``k``
at index ``h_w(k)``, where ``h_w`` is an H3 hash: bit ``j`` of the index is
the parity of ``k & Q_w[j]``. The two 11 x 32 matrices ``Q_0`` and ``Q_1``
are constants in ``ut_lookup_hash_pkg``, which
``rtl/lookup/gen_hash_matrix.py`` generates from a fixed seed. The script
checks that each matrix has full rank on the low eleven key bits, so 2,048
consecutive IDs aligned to 2,048 land in distinct entries of each way, and
so do 1,024 aligned to 1,024.

The 1,024 instruments fill a quarter of the 4,096 way entries. With two
ways of 1,024 entries the table would sit at the load limit of two-choice
cuckoo hashing, and a long run of deletes and inserts fills the stash until
an insert is refused. We doubled the ways rather than giving each index a
bucket of two entries, because the lookup and the engine keep their
one-entry-per-way compare and writes and only the hash width and the walk
change.

Lookups
~~~~~~~

A lookup starts for every ``TOK_FIELD`` token with ``field == FLD_INST``
whose message type is not a heartbeat. In the token's cycle both ways are
read at their hashed index and the stash is compared. In the next cycle the
two way entries are compared, and the result is registered. The result
(``hit``, ``slot``) leaves on ``o_res`` exactly ``LOOKUP_LAT`` cycles after
the token; when ``LOOKUP_LAT`` is above 2 the registered result is delayed
by plain registers. A key found in more than one place (only possible in
the middle of a move) returns the same slot from each.

A lookup sees the table as it was at the start of the token's cycle. Every
command step keeps each stored key in at least one place at every cycle
boundary, so a key that is present before and after a command is never
missed by a lookup during it. A miss (``hit = 0``) pulses ``o_stat_miss``
with the result.

Commands
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - meaning
   * - ``i_cmd_valid``, ``i_cmd``
     - one-cycle request while ``o_cmd_busy`` is low: ``op``, ``key``,
       ``slot``
   * - ``o_cmd_busy``
     - high from the cycle after the request up to and including the cycle
       of ``o_cmd_done``
   * - ``o_cmd_done``, ``o_cmd_result``
     - one-cycle pulse with the result code

Results are checked in this order:

.. list-table::
   :header-rows: 1

   * - result
     - insert
     - delete
   * - ``LKR_SLOT_RANGE``
     - slot at or above ``NUM_INSTRUMENTS`` (cannot occur in this build)
     - never
   * - ``LKR_DUPLICATE``
     - key already in a way or the stash
     - never
   * - ``LKR_ABSENT``
     - never
     - key in neither way nor the stash
   * - ``LKR_FULL``
     - both of the key's way entries are occupied, both path searches
       failed and all eight stash entries are in use
     - never
   * - ``LKR_OK``
     - the key was placed
     - the key was removed

The table does not check that slots are unique. Software must not map two
keys to one slot.

An insert reads the key's two way entries and compares the stash. If the
way-0 entry is free the key goes there, else if the way-1 entry is free it
goes to way 1. Otherwise we look for a cuckoo path: starting at the key's
way-0 entry, we follow each occupant to its entry in the other way until a
free entry turns up, reading at most ``MAX_PATH`` (16) entries. If that
fails we try again starting from way 1, and if both fail the key goes to
the lowest free stash entry, or is refused with ``LKR_FULL`` when the stash
is full. A path found is executed from its free end backwards: each
occupant is written to its new entry before the entry it came from is
overwritten by the next one, and the new key is written last. No key is
ever taken out of the table before its new place holds it, so nothing is
lost.

A delete clears the key's entry. If the key was in a way, every stashed key
is then tried again, lowest stash entry first, in the same way as an insert:
its own two entries, then the two path searches. A stashed key that finds a
place is written to its way entry and leaves the stash on the same clock
edge, so a lookup finds it in one place or the other. The freed entry can
thus take a stashed key whose own entries are both occupied, through a path.
A key that still does not fit stays in its stash entry. A delete of a
stashed key only clears its stash entry.

With random IDs and 1,024 keys, a Python model of this algorithm (``python3
dv/unit/lookup/churn_model.py``, run by hand) deleted a random slot's key
and inserted a new one on that slot 100,000 times in each of 100 key sets.
It saw no ``LKR_FULL`` in these 10,000,000 replacements, and the stash never
held more than one key, so 1,024 instruments fit through long runs of
deletes and inserts. IDs chosen to share both of their way entries still
overflow the stash from the eleventh on. In ``make unit-lookup`` the same
churn over 12 key sets of 6,000 replacements sees no refused insert, the
random fill of an empty table reaches 2,356 keys before the first
``LKR_FULL``, and 1,024 consecutive IDs all go straight into way 0 without
the stash.

The command engine uses the way RAMs only in cycles without a lookup
token, so lookups never wait. A command's completion time is therefore
free. Without lookups an insert takes at most 110 cycles from the request
to ``o_cmd_done`` (two searches of 15 reads, 15 moves of three cycles and
the final write). A delete from a way takes 5 cycles with the stash empty,
and otherwise up to 110 more for each stashed key it tries again, so at
most 885. Every lookup token on a cycle the engine needs adds one. ``make
unit-lookup`` prints the longest command it saw.

Initialisation
~~~~~~~~~~~~~~

After reset a walk clears the valid bit of every entry of both ways, one
index a cycle (2,048 cycles). Until it is done ``o_init_done`` is low,
every lookup misses and a command waits (``o_cmd_busy`` high). The stash is
cleared by the reset itself.

Book
----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_tok_valid``, ``i_tok``, ``i_lk_valid``, ``i_lk``
     - in
     - message stream and lookup results
   * - ``o_leg_rd_en``, ``o_leg_rd_pair``, ``i_leg_rd_data``
     - out, out, in
     - leg-table read, data the next cycle
   * - ``o_leg_commit``
     - out
     - one-cycle pulse as a commit passes the leg-table reads
   * - ``o_est_rd_en``, ``o_est_rd_pair``, ``o_cmp_rd_en``,
       ``o_cmp_rd_pair``
     - out
     - estimator and comparator table reads, in the cycle the update they
       belong to is on ``o_pupd``
   * - ``o_est_commit``, ``o_cmp_commit``
     - out
     - one-cycle pulses in the cycle a commit record is on ``o_pupd``
   * - ``i_fo_wr_*``, ``o_fo_wr_done``
     - in, out
     - fan-out lane write, held until done
   * - ``i_bk_rd_valid``, ``i_bk_rd_slot``, ``o_bk_rd_done``,
       ``o_bk_rd_data``
     - in, in, out, out
     - software book read, held until done
   * - ``o_pupd_valid``, ``i_pupd_credit``, ``o_pupd``
     - out, in, out
     - pair stream to the estimator, one record a pulse, sent against
       credits (see `Pair-update stream`_)
   * - ``o_ev_ingress``, ``o_ev_lookup``, ``o_ev_field``, ``o_ev_book``,
       ``o_ev_fanout``
     - out
     - stage events of BBO messages (see `Stage events`_)
   * - ``i_tag_held`` (``msg_tag_vec_t``)
     - in
     - message tags held by the builder and the log, one bit a tag (see
       `Message tags`_)
   * - ``o_init_done``
     - out
     - the initialisation walk has finished
   * - ``o_stat[0]``, ``o_stat[1]``
     - out
     - one-cycle pulses, registered, so one cycle after the event: invalid
       BBO, dropped pair update

Per-slot state
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - state
     - storage
     - after reset
   * - instrument ID, bid and ask price, bid and ask quantity, last update
       sequence
     - single-port RAM, one 224-bit word per slot
     - zero (initialisation walk)
   * - stale flag
     - flop vector
     - set for every slot
   * - touched flag
     - flop vector
     - clear
   * - usable flag (status open and not stale)
     - flop vector
     - clear
   * - trading status, two copies, with ``current`` and ``dirty`` bits
     - flops
     - ``TRD_HALTED`` in both copies, ``current`` and ``dirty`` clear, so
       an instrument trades only after a status message opens it
   * - fan-out table, four lanes of (valid, pair)
     - single-port RAM, one 36-bit word per slot
     - every lane invalid (initialisation walk)

The book does not store a mid. It forms every update's mid as two vectors
from the quote and the BBO's weight (see `Weight and mid vectors`_), and
keeps the mid's validity as the stale flag.

The trading status seen by the book is ``copy[current ^ dirty]``. A status
message writes ``copy[!current]`` and sets ``dirty``. A good verdict sets
``current ^= dirty`` and a bad one leaves ``current``; both clear every
``dirty`` bit in one cycle.

Messages
~~~~~~~~

The book acts on a message only if its lookup hit. Fields are taken from
the data word of their ``TOK_FIELD`` token. The trading state is byte 8 of
a status message (bits [7:0] of field 2), and a value above 3 is read as
``TRD_HALTED``.

.. list-table::
   :header-rows: 1

   * - message
     - effect
   * - BBO, valid (both quantities non-zero and bid below ask, signed)
     - when the ask price arrives: the RAM word is written (ID, prices,
       quantities, packet sequence), stale is cleared, touched is set and
       the pair updates are issued
   * - BBO, empty side or crossed
     - the RAM word is written as above, stale and touched are set,
       ``o_stat[0]`` pulses and no pair update is issued
   * - status
     - once both the lookup result and the status word have arrived, the
       status is written as above and touched is set, and stale is left as
       it is
   * - trade, heartbeat
     - nothing
   * - lookup miss
     - nothing

A message whose frame ends before its last word is cut off. If it is a BBO
that has not reached its ask price, it issues nothing, and its leg reads
stop after the frame end's cycle. A leg read in that cycle still goes out,
because the read request does not look at the incoming token, and the entry
it returns is ignored. A lookup result that comes back after the frame end
of a cut-off message is ignored, so a cut-off status message whose result
is late changes nothing.

Frames, loss and commits
~~~~~~~~~~~~~~~~~~~~~~~~

Everything a frame does to the book counts only if its verdict is good.

.. list-table::
   :header-rows: 1

   * - token
     - effect
   * - ``TOK_FRAME_START``
     - packet sequence and frame ID are kept for the frame's updates and
       RAM writes
   * - ``TOK_FRAME_END``, ``VRD_GOOD``
     - ``current ^= dirty``, ``dirty`` and touched cleared
   * - ``TOK_FRAME_END``, any other verdict
     - every touched slot is set stale, ``dirty`` and touched cleared, so
       every touched slot gets back the status it had before the frame
   * - ``TOK_LOSS``
     - every slot stale
   * - ``TOK_COMMIT``
     - the book's epoch becomes the token's data and ``o_leg_commit``
       pulses

A commit takes effect one cycle after its token arrives: ``o_leg_commit``
pulses and the epoch changes in that cycle. The records of frame ends and
commits also go to the pair stream one cycle after their token. A frame end
or loss reaches the flags one cycle later still. With the token in cycle
``t``, leg checks up to cycle ``t + 2`` and software reads done up to then
see the flags as they were before it, and those from ``t + 3`` on see its
effect.

The extra cycle is there for a frame that ends right behind a BBO's ask
price, which happens when a live copy fails or a replay is withdrawn just
after that word. The lanes of a BBO are checked up to three cycles after its
ask price, so with the ask in cycle 20 and a bad frame end in 21 the four
lanes are checked in 20 to 23 on the book before the end, and the end's
stale flags and restored status show from cycle 24. The next message cannot
fetch its fan-out word before ``t + 5`` (frame start, header and ID, then
the lookup), so its checks always see the token's effect.

The quotes of a bad frame stay in the RAM, with the slot stale. As an
example, X is halted and a corrupted status message in a frame on line A
opens X. Until the verdict X reads as open. The frame fails, so X is stale
and halted again. A later valid BBO for X clears stale, and X stays halted
until a good status message opens it.

Fan-out
-------

The fan-out table lists up to four pair-table entries per slot, pairs and
baskets alike. A lane names the entry only, not the leg. At the lookup
result of a BBO that hit, the book reads the slot's fan-out word. In the
next cycles it reads the leg table (``o_leg_rd_en``, one valid lane a
cycle, in lane order) and checks each lane as its leg entry returns.

The slot is compared with every leg slot of the entry: ``slot_a``,
``slot_b`` and, when ``basket`` is set, ``slot_c``. Leg c of a pair is not
looked at, whatever ``slot_c`` holds. The compares give the leg mask, one
bit a leg (bit 0 is leg a, bit 2 leg c). A lane goes forward only if the
entry is enabled and the mask is not empty, and it becomes one update that
carries the mask in ``leg_mask``. Legs that share an instrument therefore
take the new quote together in one update and never leave the entry half
updated. As an example, a basket with legs a and c on X and leg b on Y gets
one update with mask ``101`` from a BBO on X and one with mask ``010`` from
a BBO on Y. A pair whose two legs are the same slot keeps the mask it had
before baskets, ``001`` (leg a alone), so a two-leg entry sends exactly
what it always did.

``tradable`` is set when every leg of the entry is open (``TRD_OPEN``) and
not stale, judged on the book after this message and before any later
token. A leg on the updated slot is judged on that slot's trading status
alone, because the valid BBO has just made it fresh and its stale flag is
written a cycle later. Every other leg is judged from its usable flag,
which the book keeps equal to "open and not stale" for every slot. Leg c
counts only in a basket. The flags of leg c are the flags of its slot, so
it turns stale and comes back under the same rules as legs a and b: after
reset, at a loss, at an invalid BBO and in a frame with a bad verdict.

The leg entry comes from a RAM read late in the cycle, and the check feeds
the pair stream's output register in the same cycle. The three usable
flags are therefore read from the flop vector straight with the three leg
slots of the entry, in parallel with the compares, and the compares then
decide which legs need their flag. Leg c only adds a third multiplexer
beside those of legs a and b, so the check adds no cycle. The updated
slot's own status is read from the fetched slot a cycle after the fetch
and registered, which keeps its 1,024-way multiplexer off the path from the
leg entry. Nothing can change that slot's status in between: an earlier
status message reaches the flags at least two cycles before the fetch, a
frame end or loss reaches them only after the last leg check of the message
(see `Frames, loss and commits`_), and a commit does not touch them. An
assertion compares the registered bit with the flags at every leg check,
and two more check that no leg read is made after a frame end or loss has
reached the flags and that no fetch comes before it has.

Software writes one lane at a time (``i_fo_wr_valid``). The book reads the
word, changes the lane and writes it back in cycles the main path does not
need, then pulses ``o_fo_wr_done``. An entry's fan-out lanes must be
written while the entry is disabled, and an entry is listed once on each
slot it has a leg on. Enabling an entry clears its estimator leg state, so
no price from before the change is used, and the leg check above keeps an
outdated lane harmless. A basket turned into a pair by a commit keeps its
lane on the old leg c's slot, which then fails the check unless that slot
is also leg a or b, and a pair turned back into a basket uses the lane
again from the first message after the commit.

Pair-update stream
------------------

The lanes of a message that passed the check leave on ``o_pupd`` as
``PK_UPD`` records, in lane order, one a cycle. The first goes in the
cycle the ask price arrives if its leg entry is there, else in the cycle
the entry returns. Each record carries the quote of the updated slot, the
leg mask, the entry's legs as the leg entry gave them (``slot[0]`` is
``slot_a``, ``slot[1]`` is ``slot_b`` and ``slot[2]`` is ``slot_c`` in a
basket and zero in a pair), the mid vectors (see `Weight and mid
vectors`_), ``tradable``, the book's epoch at the message
(commits only come between messages), and the trace (packet sequence,
message index, frame ID, message tag, lane). The estimator passes the legs
on, so the tables keyed by instrument can be read ahead of the signal
further down. A basket's update takes the same cycle and the same credit
as a pair's, so the timing below holds for any mix of entries.

Every ``TOK_FRAME_END`` adds a ``PK_FRAME_END`` with ``fend = {good,
verdict}`` and the epoch in force, and every ``TOK_COMMIT`` a ``PK_COMMIT``
with the new epoch. Their trace holds the token's frame ID and the packet
sequence of the last ``TOK_FRAME_START`` (0 before the first one), and every
other field is zero. They follow the updates of the messages before them
and are never dropped. If they arrive while a message's updates are still
being issued they wait in a 4-entry hold queue.

Updates go through an 8-entry queue into the output register, straight
into the register when the queue is empty. A record is on ``o_pupd`` for
exactly one cycle (``o_pupd_valid``), and the estimator always takes it into
its skid buffer. The book may only send while it holds a credit for that
buffer. It starts with ``PUPD_CREDITS`` (three) after reset, spends one on
every record (updates, frame ends and commits alike) and gets one back with
every ``i_pupd_credit`` pulse, which the estimator raises a cycle after it
issues a record from the buffer. A credit can be spent in the cycle it comes
back, and an assertion checks that the count stays within 0 to
``PUPD_CREDITS``. When the estimator issues every record in the cycle it
arrives, a credit returns two cycles after it was spent, so two credits
carry one record a cycle. As an example, records go into the output
register at cycles 10 and 11. The first is on ``o_pupd`` and issued at 11,
its credit is back at 12 and pays for a third record that cycle, and so on.
The third credit lets the book keep sending through a one-cycle hold of the
estimator. After a longer hold the skid buffer is full and the book has no
credit, and from the first credit that comes back the records again leave
one a cycle.

An update is dropped and counted (``o_stat[1]``) when, in its cycle, the
queue is full and does not pop, or when frame-end or commit records older
than it are still waiting. At line rate (a BBO every 8 cycles, four updates
each) the queue holds at most one record unless the estimator holds records
in its skid buffer, so nothing is dropped.

The book also drives the estimator's and the comparators' table reads,
because it holds the pair a cycle before the estimator does. In the cycle an
update is on ``o_pupd``, ``o_est_rd_en`` and ``o_cmp_rd_en`` are high and
``o_est_rd_pair`` and ``o_cmp_rd_pair`` carry its pair, so the data reach the
estimator one cycle later. In the cycle a commit record is on ``o_pupd``,
``o_est_commit`` and ``o_cmp_commit`` pulse, and both tables flip there. An
update before the commit therefore reads the old bank and one after it the
new bank, as the epoch rules ask. The strobes are registers loaded together
with the output register, and frame-end records raise none of them.

Weight and mid vectors
----------------------

Every ``PK_UPD`` record carries its leg's mid as two 45-bit vectors,
``mid_vec[0]`` and ``mid_vec[1]``, in units of 2^-12 half tick. The
estimator adds them, and the mid is the sum modulo 2^45. The lane's leg
entry decides which mid goes out. Its ``weighted`` bit is read with the rest
of the entry, from the bank of the message's epoch, and rides with the lane
record to the issue stage.

.. list-table::
   :header-rows: 1

   * - entry
     - ``mid_vec[0]``
     - ``mid_vec[1]``
   * - plain (``weighted`` clear)
     - ``bid <<< 12``
     - ``ask <<< 12``
   * - weighted
     - sum vector of the carry-save tree
     - carry vector of the tree, so that the two add up to ``((bid + ask)
       << 12) + (ask - bid) * u``

Frame-end and commit records carry zero vectors. The weight ``u`` and the
mid are specified bit for bit in *Spread estimator arithmetic*, Weighted
mid. The book computes ``u`` for every valid BBO, whatever its lanes are,
so one BBO gives a plain and a weighted entry each its own mid.

``ut_book_weight`` computes ``u`` in two register stages. The first forms
``S = bq + aq`` and ``D = bq - aq`` while a priority encoder finds the
leading one ``p`` of ``bq | aq`` beside the add. Both are then shifted left by
12 and right by ``p`` in one shifter, which is the spec's shift by ``h = p -
12`` in either direction, and the stage registers the table index ``i = Sn >>
3`` and ``Dn``. The second looks up ``R = recip(i)``, multiplies, rounds and
saturates to ``[-4096, 4096]``. There is no divider.

``recip`` is a constant function in ``ut_book_recip_pkg``, a case statement
over the 11-bit index with one item for each index from 512 to 2,047 and 0
for the rest. ``rtl/book/gen_recip_table.py`` writes it. Before writing,
the script checks that ``R`` spans 4,097 to 16,368 and has no tie, and that
``|u/4096 - (bq - aq)/(bq + aq)|`` stays within 2^-9 for every book with
both quantities below 2^13 and for a sample at every leading-one position
(random and lopsided books, sums just below powers of two). The largest
error it finds is 5.17 units of 2^-12, against the limit of 8 and the
analysis' 6. Books with both quantities past 2^13 can reach about 5.5
units (``bq`` = 2,167,144,447 and ``aq`` = 9,699,329 give 5.499), and the
weight testbench takes that book among its own. ``make lint-tables`` runs the script with ``--check``, which
fails when the committed package differs from a fresh one.

The weight must be ready in the cycle of the ask price, because the first
lane can enter the output register then. At line rate the ask price comes
two tokens after the ask quantity, so the weight's first stage takes the
ask quantity in its own cycle, as it is written into its register, and the
bid quantity from its register. As an example, a BBO's tokens arrive one a
cycle from its header at cycle 10:

.. list-table::
   :header-rows: 1

   * - cycle
     - token
     - weight and mid
   * - 12
     - bid quantity
     - written into its register
   * - 13
     - ask quantity
     - stage 1 takes ``bq`` from the register and ``aq`` from the token
   * - 14
     - bid price
     - stage 2: table, product, rounding and saturation
   * - 15
     - ask price
     - ``u`` and the bid price are in registers; the first lane's mid
       vectors go into the output register with the record
   * - 16 to 18
     - timestamps, next header
     - later lanes take their mid from the message context

The quantity registers hold their values until the next BBO's quantity
fields, which come after this message's ask price. With idle cycles between
the fields the ask price comes later still, and ``u`` is then the same
value, from the same quantities. ``u`` is kept in the message context with
the quote, so lanes that issue after the ask price, or wait in the queue,
carry the weight of their own message.

``ut_book_mid`` forms the vectors without a carry-propagate add on the ask
price, which arrives late from the input port. ``u`` is taken in seven
radix-4 digits, and each row ``d * (ask - bid)`` is kept as a row of the ask
and a row of the bid. The bid rows, ``bid << 12`` and the carry-in bits of
the inverted rows depend only on registers, so they are summed into one
vector early in the cycle. The seven ask rows, ``ask << 12`` and that vector
go through a four-level carry-save tree of full adders, and its two outputs
are the vectors. A plain lane takes the shifted quote instead, selected by
the lane's ``weighted`` bit. The issue stage picks the message context by
``active_r``, which is a register, and not by the late start of the message,
so the early operands stay early.

An assertion in ``ut_book`` checks the weight at every valid ask price
(see `Verification`_). One in ``ut_book_issue`` compares the sum of the vectors of every
update that enters the stream with the mid computed directly from the
quote, ``u`` and ``weighted``. ``ut_book_weight`` asserts that the
normalized sum lies in ``[2^12, 2^14)``, the normalized difference in
``[-2^14, 2^14)``, every used table entry in 4,097 to 16,368 and ``u`` in
``[-4096, 4096]``.

Stage events
------------

Every BBO message gets a message tag when its header field arrives from the
arbiter (see `Message tags`_ for which one). Every BBO header token takes
one, also in a frame that later turns out bad, a BBO whose lookup misses, a
BBO cut short and a copy replayed from a standby ring (a new token for the
book). No other message type gets a tag or raises an event. The tag goes
into ``trace.tag`` of each of the message's pair updates, so a trigger is
named by ``(trace.tag, trace.lane)`` from the book onwards. ``trace.lane``
is the lane's index in the slot's fan-out word (0 to 3), so the lanes of one
message can have gaps where a lane is invalid or fails its leg check.

Each event output is a registered ``stage_ev_t`` that is valid for one
cycle. The table gives the cycle a stage's event refers to at the book and
the tap delay, the number of cycles from that cycle to the one in which the
event is valid. The message-level events carry lane 0.

.. list-table::
   :header-rows: 1

   * - output
     - raised for
     - counted from
     - tap delay
     - ``last``
   * - ``o_ev_ingress``
     - the header field (``FLD_HDR``) of every BBO
     - the header token's cycle
     - 1
     - never
   * - ``o_ev_lookup``
     - the lookup result of a BBO whose path is still live
     - the result cycle (``i_lk_valid``)
     - 1
     - on a miss, or while the book's initialisation walk runs
   * - ``o_ev_field``
     - the ask price of a BBO whose lookup hit
     - the ask price token's cycle
     - 1
     - never
   * - ``o_ev_book``
     - the book write of a BBO whose lookup hit, or the cut of a BBO
       (below)
     - the ask price token's cycle, or the cutting ``TOK_FRAME_END``
       token's cycle
     - 4
     - when no lane of the message entered the pair stream, and always
       for a cut
   * - ``o_ev_fanout``
     - every ``PK_UPD`` record
     - the cycle the record is on ``o_pupd`` (``o_pupd_valid``)
     - 1
     - never

``o_ev_fanout`` carries the record's tag and lane. The book's token input is
the arbiter's output, so a token's cycle at the book is the cycle it leaves
the arbiter. The timestamps of ``INGRESS`` and ``FIELD`` refer to the port
cycle that carried the word's last byte, which is two cycles before the
token leaves the arbiter when the packet is forwarded cut-through with the
arbiter's skid empty. Counted from that port cycle, both events are valid
three cycles later (four with the skid full). For a copy replayed from a
standby ring the port cycle is taken as the token's cycle less two. Every
other book event refers to the cycle in the table.

A message's path is live from its header until it ends. It ends at a
``last`` event, and it passes on to its lanes at a ``BOOK`` event without
``last``. These are the paths a BBO can take:

.. list-table::
   :header-rows: 1

   * - case
     - events
   * - lanes enter the pair stream
     - ``INGRESS``, ``LOOKUP``, ``FIELD``, ``BOOK``, then ``FANOUT`` for each
       lane that entered
   * - invalid quote, no valid or enabled lane, or every lane dropped at the
       full queue
     - ``INGRESS``, ``LOOKUP``, ``FIELD``, ``BOOK`` with ``last``
   * - lookup miss
     - ``INGRESS``, ``LOOKUP`` with ``last``
   * - frame ends before the lookup result (or before the instrument field)
     - ``INGRESS``, ``BOOK`` with ``last``
   * - frame ends after a hit and before the ask price
     - ``INGRESS``, ``LOOKUP``, ``BOOK`` with ``last``

A frame that is withdrawn or dropped by the arbiter after it started reaches
the book as a ``TOK_FRAME_END`` with a bad verdict, so its cut message ends in
the same way. A lookup result in or after the cycle of the cutting frame end
raises no event. The verdict of a frame does not end any path: a bad frame's
lanes go on down the pair stream and end further on.

``BOOK`` waits four cycles because the lanes of a message resolve one a cycle
from the ask price, the fourth three cycles after it, and ``last`` must say
whether any lane entered. As a result, the ``BOOK`` event of a message can
be valid after the ``FANOUT`` event of its first lane, whose reference cycle
is at least one cycle later. ``BOOK`` refers to the ask price's cycle at the
book, so its timestamp is two cycles after that of ``FIELD``. The ask price
leaves the arbiter at least two cycles after the lookup result, so the
timestamp of ``FIELD`` is never below that of ``LOOKUP`` but can equal it,
as in the example below. The event registers load from signals that the
main path already forms, so they add no cycle and no logic depth to the path
to the pair stream, only a register load on some of its nets.

As an example, a BBO's header arrives at cycle 10, its instrument ID at 11,
the hit at 13 and its ask price at 15, and it has two enabled lanes. Its
events are valid with ``INGRESS`` at 11, ``LOOKUP`` at 14, ``FIELD`` at 16,
``FANOUT`` of the first lane at 17 and of the second at 18, and ``BOOK`` at
19 without ``last``. Their timestamps are 8, 13, 13, 16, 17 and 15.

Message tags
------------

``ut_book_tags`` hands out the tags. The first BBO after reset takes tag 0,
and every later one takes the first tag after the previous BBO's tag, modulo
128, whose bit in ``i_tag_held`` is clear. The order builder sets a tag's
bit while a decision of that message waits in its queue, rides in a burst or
waits for its outcome, and the log sets it while an outcome waits for its
record. The interface specification gives the exact hold of each decision
(*Decision log*, Message tags). A group held at the order port for any time
therefore keeps its tag, and the monitor and the log never see two messages
under one tag at once.

The search for the next tag runs between headers. Inside a packet two BBO
headers are at least 8 tokens apart, because a BBO is 8 fields. A BBO cut
right after its header can be followed by the next frame's first BBO three
tokens later (frame end, frame start, header), so the search must be done
within three cycles. It takes two registered steps after the header:

.. list-table::
   :header-rows: 1

   * - cycle
     - step
   * - H
     - header token, takes the prepared tag, ``i_tag_held`` registered
   * - H + 1
     - the free tags (the inverted held vector) are rotated so that bit 0 is
       the tag after the new one, the new tag itself is masked, and each
       group of 16 finds its first free bit
   * - H + 2
     - the first group with a free bit gives the offset, and the next tag is
       the new tag plus 1 plus the offset
   * - H + 3
     - the next tag is ready for a header

The steps run in every cycle, so the prepared tag follows ``i_tag_held`` as
it was three cycles before the next header's token, which is the cycle
``T - 1`` for a message whose ``INGRESS`` timestamp is ``T``. Results found
from the old tag in the header's cycle and the one after it are discarded.
Step 1 is a seven-level shifter followed by 16-input priority encoders, and
step 2 an 8-input priority encoder, a multiplexer and a 7-bit add. Synthesis
of ``ut_book_tags`` on its own at the slow corner (``make synth
TOP=ut_book_tags`` with a file list of ``ut_pkg`` and the module, run by
hand, the block's constraints giving its ports their default budgets) met
the 2,778 ps period with 251 ps to spare in 1,467 cells and 183 registers,
the latest path running from the current tag into step 1. The whole block
has not been synthesized with it. The tag path to the stage events
and the pair stream is unchanged: the header still loads a register with a
tag that was ready before it arrived.

If every tag but the current one is held, the search finds none and the tag
after the current one is taken, and an assertion in ``ut_book_tags`` reports
it. The builder's queue holds 8 decisions and one frame's burst at most 45
BBO messages, so this needs the log's queues to hold decisions of about 70
further messages at once, which ordinary traffic does not come near.

Software book reads
-------------------

``i_bk_rd_valid`` reads the slot's RAM word in a cycle without a BBO write,
and ``o_bk_rd_done`` pulses a cycle later with the word, the stale flag and
the trading status as they are in that cycle.

Initialisation
--------------

After reset the book clears the fan-out table and the book RAM, one slot a
cycle (1,024 cycles). Until it is done ``o_init_done`` is low and fan-out
writes and book reads wait.

Unit boundary
-------------

Every output of the book that goes to another unit is driven from a
register or from the fan-out RAM, through logic that reads no input port.
The pair stream, its table strobes and ``o_leg_commit`` come from
registers. The leg read request (``o_leg_rd_en``, ``o_leg_rd_pair``) is
picked from the fan-out word as the RAM returns it, or from the lanes
registered after it, which is what lets the first leg entry return in time
for the update at cycle 3. ``o_stat`` goes to the status unit and on to the
counters, so it is registered and counts one cycle after the event.

The estimator's credit and the leg entry act on the pair stream in the
cycle they arrive, and their paths end at the output register and the
queue.

.. list-table::
   :header-rows: 1

   * - result (``make pnr-synth UNIT=ut_book``)
     - high effort (default)
     - ``SYNTH_EFFORT=medium``
   * - input-to-output paths
     - none (``inout: PASS``)
     - none (``inout: PASS``)
   * - worst setup slack against the unit constraints
     - +13.1 ps, from the message context (``active_r``) through the
       weighted mid into the pair stream's output register
     - +2.2 ps, from the ask price (``i_tok``) to the update queue
   * - ask price into the output register or the update queue
     - +14.6 ps
     - +2.2 ps
   * - message context through the weighted mid into the output register
       or the update queue
     - +13.1 ps
     - +23.5 ps
   * - weight stage 2 (table, product, rounding, saturation)
     - +18.3 ps
     - not among the paths the report lists
   * - ask quantity into weight stage 1
     - not among the paths the report lists
     - not among the paths the report lists
   * - leg read request, fan-out RAM to ``o_leg_rd_pair``
     - +56.8 ps
     - +40.7 ps
   * - ideal-clock timing of the unbuffered netlist, for reference
     - -155.0 ps, from ``active_r`` through the mid into the update queue
     - -204.5 ps, from ``active_r`` through the mid into the output
       register
   * - cells, registers
     - 76,648, 14,342
     - 80,487, 14,342

Synthesis trades spare time for area, so the worst slack of a run sits
close to zero and its place moves between paths of similar length from one
small change to the next. Before the weight and the mid vectors the same
target gave +5.7 ps on the ask price's path with 71,175 cells and 13,489
registers, so the weighted mid costs about 5,500 cells and 850 registers.
Before frame ends and losses were held a cycle longer on their way to the
flags, it gave +5.4 ps on the ask price's path with 76,637 cells and 14,339
registers at high effort. The same target on the RTL before baskets, run by hand,
gave +2.6 ps on the software read's path with 69,813 cells and 13,332
registers. With the updated slot's status read straight from the fetched
slot instead of a register, ``tradable`` became the worst path at +2.1 ps
(73,749 cells), which is why that read is now registered.

The flags take a message's effect one cycle after the book sees it (the
ask price of a BBO, or the status once both its result and its word are
in). Taken in the same cycle, the status result, which comes late from the
lookup, has to reach the flags of all 1,024 slots, and synthesis left that
path +5.3 ps. Frame ends and losses are registered once more on their way
to the flags, for the reason given in `Frames, loss and commits`_, and the
first leg check of a later message still comes several cycles after they
are written. A software read whose done cycle falls between an event and
its effect sees the flags from before the event.

Latency
-------

A message whose ID arrives four cycles before its ask price (cycle -2, with
the ask at cycle 2) gets its lookup result at cycle ``LOOKUP_LAT - 2``, which
is cycle 0 with ``LOOKUP_LAT`` of 2. The fan-out word follows a cycle later
and the first leg entry a cycle after that, so the updates are on
``o_pupd`` at cycles 3 to 6 as budgeted. ``make unit-book`` measures the
latency of every update against that figure.

Verification
------------

``make unit-lookup`` checks every lookup result and its latency against an
associative array, and every command result. It covers lookups during
insert and delete storms at stream rate and denser, lookups in the first
cycle after reset and during the walk, a command waiting for the walk, a
reset in mid-traffic, twelve IDs that share both entries (two in the ways,
eight in the stash, then ``LKR_FULL``, a refill from the stash after a
delete, duplicates and absent keys), 1,024 consecutive IDs and a random
fill to ``LKR_FULL``.

``make unit-book`` drives the book with its own lookup, leg-table and
estimator models and checks the pair stream, book reads and counters against
a reference model in the testbench, written from the rules on this page.
The estimator model takes every record into a skid buffer of
``PUPD_CREDITS`` entries, issues the head in every cycle it does not hold
it (a record that finds the buffer empty in the cycle it arrives), and
returns the credit a cycle later. The testbench counts the book's credits
and fails a record sent without one, a count outside 0 to
``PUPD_CREDITS`` and a skid buffer overflow, and it checks that the table
reads are high exactly with an update and
carry its pair, that the commit strobes pulse exactly with a commit record,
and that ``slot`` matches the leg table. It covers the
corrupted-status case above and its opposite, stale and invalid-BBO rules,
loss, fan-out checks (disabled pair, slot not a leg, invalid lane, leg b, a
pair on one slot, a commit between two messages of a frame), frames cut
inside a BBO and followed at once by a commit, a loss or the next frame,
line rate with four updates a BBO with and without short estimator holds
(no drop allowed, and without holds every update at its cycle), an
estimator that issues 15% of the cycles (drops must match ``o_stat[1]``),
random traffic with bad frames, gaps, undefined status codes and commits,
book reads and fan-out writes on quiet slots during line-rate traffic, and
a reset in mid-frame with both software ports used in the first cycle after
it. ``test_hold_release`` stalls the estimator until its skid buffer holds
three records and the queue eight, so that a commit waits in the hold
queue, and resumes it at the next BBO's ask price. ``test_commit_then_lanes``
sends a commit token between two BBOs and checks that the four lanes of the
second leave on four consecutive cycles, first with the estimator issuing
every record at once and then after a hold that leaves the commit and the
lanes in the queue. There the first returned credit must pay for a record
in its own cycle, and the commit and the four lanes must leave on five
consecutive cycles. The testbench's model also predicts every stage event from the token
stream and the rules in `Stage events`_, with its cycle, tag and ``last``,
including BBOs cut after one to five words with and without a hit. Under
heavy backpressure, where the model cannot tell which lanes the queue drops,
``BOOK`` must be ``last`` exactly when the dropped-update pulses in the
message's four resolve cycles account for all of its lanes. The model gives
each header its tag by the rule in `Message tags`_, from the held tags the
testbench drove three cycles before it. In ``test_tag_hold`` the testbench
holds the tag of one message in five, from 15 to 40 cycles after its header,
for 200 to 3,000 cycles, over 720 BBOs at line rate, and checks that no held
tag is handed out. Against the book before the skip was added this test
found 117 held tags handed out again (run by hand with the port added and
not used). Both testbenches also check, through the RAM models, that the
walks leave no valid lookup entry and no non-zero book or fan-out word.

The standard and mixed tables of ``make unit-book`` make a random half of
their entries weighted, and the random commits also flip ``WEIGHTED``. A
plain update must carry exactly ``bid <<< 12`` and ``ask <<< 12``. For a
weighted update the testbench compares the sum of the two vectors modulo
2^45 with its own reference weighted mid, written from *Spread estimator
arithmetic* (the vectors themselves are free), and the rest of the record
exactly. The random traffic draws quantities of 0, 1, 2^32 - 1 and
1,048,574 among random ones and quotes near both price limits.
``test_weighted_lanes`` puts one instrument in plain and weighted pairs and
baskets and runs it at line rate with the latency of every update checked,
then with gaps between the fields, then with a commit inside a frame that
swaps the kinds. Every weighted update is written to a file that NumPy
holds to the bound against the exact size-weighted mid after the run.

An assertion in ``ut_book`` also compares the weight at each valid ask
price with the weight of the message's registered quantities, so the
line-rate and gapped traffic checks that the weight belongs to its message.
With the weight fed from the registered ask quantity, a cycle late at line
rate, that assertion failed 788 times in ``make unit-book`` (run by hand on
a copy).

``make unit-weight`` (``dv/unit/weight``) drives ``ut_book_weight`` and
``ut_book_mid`` on their own against the testbench's reference: equal
books, 1 against 2^32 - 1 both ways, every leading-one position of
``bq | aq`` in both orders, sums at and just below each power of two,
books from 2,047 to 1 past 2^20 to 1 where the saturation acts, both signs,
and random books, one a cycle back to back and again with held and idle
cycles, each weight checked exactly two cycles later. The mid vectors are
checked on plain and weighted quotes from narrow spreads to the price
limits, with ``u`` of -4,096, 0 and 4,096 among them. NumPy then checks
every weight against the exact ratio (worst 5.499 units of 2^-12 against
the bound of 8) and every weighted mid against the exact size-weighted mid
within ``(ask - bid) * 2^-10`` tick (worst 0.0024 tick up to four-tick
spreads, and 0.675 of that bound beyond), and recomputes both from the specification's integer steps.

The basket tests set up small leg tables of their own.
``test_basket_legs`` updates a basket on each of its legs while the other
legs are stale and then fresh, gives a pair a ``slot_c`` on a traded slot
with a fan-out lane there, and turns a basket into a pair and a pair into a
basket by a commit between two messages of a frame and back by a commit
right behind a frame end. ``test_basket_same_inst`` has baskets with legs a
and c, a and b, b and c and all three legs on one instrument, next to a
pair on one slot, with the shared instrument made stale and then halted.
``test_basket_leg_c_flags`` makes leg c stale after reset, by an invalid
BBO, by a loss and by a bad frame, and not open by a halt, an auction, an
undefined code and a halt inside a bad frame. ``test_basket_shared_lanes``
puts one instrument in two pairs and two baskets, as leg a, b, b and c, and
runs it at line rate with the latency of every update checked. The
line-rate and random tests then run a second time on a mixed table in
which every used instrument is a leg of four entries (48 pairs and 36
baskets), and at half of its commits the random run turns three random
entries from basket to pair or back. The testbench counts basket updates
by mask and the basket updates that leg c alone holds back, and fails
unless every basket mask, both pair masks and both leg-c cases were seen.

``test_end_after_ask`` puts four entries on X as leg a, each with leg b on
its own instrument, and ends a frame bad one cycle after the ask price of a
BBO on X. The frame's first message touches a leg of lane 3 in four ways: a
valid BBO on it, a status that opens it while it is halted, a BBO on it with
lane 3 a basket quoted on its leg c, and a status that opens a halted X
itself. A replay that stops the same way follows, then the good copy. A
commit comes right behind the first end in three of the cases, and a loss
right behind the good copy's end in the status case of lane 3. The model must expect all four lanes of the first copy tradable, and
the pair stream must match it with the latency of every update checked.
Book reads of the touched slot check that the end's effect is absent two
cycles after its token and present three cycles after it.

.. list-table::
   :header-rows: 1

   * - result (``make unit-book``)
     - value
   * - checks passed
     - 209,466 with the default ``SIM_SEED=1``, none failed; before the
       weighted entries 185,646 with seed 1, 185,958 with 2 and 186,265 with
       3 (the rows below were counted then, with seed 1)
   * - weighted and plain updates, updates from a BBO that fed both kinds,
       updates with a saturated weight
     - 6,621, 6,706, 10,638, 296
   * - stage events checked
     - 27,332
   * - records checked with their strobes (updates, commits)
     - 12,465 (11,816, 195)
   * - pair updates by leg mask (a, b)
     - 4,827, 4,944
   * - basket updates by leg mask (a, b, c, ab, ac, bc, abc)
     - 541, 768, 521, 9, 188, 12, 6
   * - basket updates held back by leg c alone (stale, not open)
     - 50, 18
   * - most credits in use at once
     - 3 of 3
   * - tags skipped in ``test_tag_hold``
     - 125, of 129 holds (89 longer than a round of tags)

Limits
------

* A pair whose two legs are one slot updates leg a alone, as before
  baskets, while a basket with two legs on one slot updates both. The rules
  differ so that a two-leg entry sends exactly what it always has.
* The book does not compare the lanes of a fan-out word with each other. An
  entry listed twice on one slot gets two updates from each BBO there, so
  software must list an entry once on each slot.
* ``BOOK`` is raised four cycles after the ask price because the fourth
  lane resolves three cycles after it. That holds because the lookup result
  comes at least two cycles before the ask price, which an assertion checks.
  The flags' hold of a frame end or loss rests on the same bound, and a
  larger ``LOOKUP_LAT`` with the same message layout would break both.
* The book skips only the tags that the builder and the log report as
  held. A trigger that stays live elsewhere for a whole round of tags (1,024
  cycles at line rate) is for the monitor's tag-reuse check to catch, and
  so is the case of no free tag. The book test does not drive that case,
  because the assertion would stop it.
* Under heavy backpressure the testbench checks ``last`` of ``BOOK`` only
  against the drop pulses of the message's resolve cycles, not against a
  model of the queue.
* The stage events were checked in the unit testbenches only. They were not
  in the top-level suite or the mutant table when this page was written.
