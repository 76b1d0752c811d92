Top-level verification
======================

The top-level testbench joins two ``ldg_top`` instances, end A and end B, over a
model of the lanes between them. Traffic, broadcast messages and register
accesses are driven at both ends, and a reference model written from the
interface specification says what each end must deliver. Every test is
self-checking and ends with ``TEST PASSED`` or ``TEST FAILED:`` and a reason.

Testbench
---------

The testbench is plain SystemVerilog (classes, queues and tasks) and runs under
Verilator with ``--timing --assert``. Its parameters ``LANES``, ``VCS``,
``RX_FRAMES`` and ``TX_FRAMES`` are passed to both devices, so you can build it
for any configuration with ``-G``.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``ldg_tb_top.sv``
     - clocks and resets, both devices, the channel, per-VC sources and sinks,
       broadcast, APB hosts, monitors, lane-error references, watchdog and the
       helper tasks
   * - ``tests/ldg_tb_steps.svh``
     - steps shared by the tests (fault injection, commits, counter checks)
   * - ``tests/ldg_tb_test_*.svh``
     - the tests, one file per group, included in ``ldg_tb_top`` and selected
       by ``+TEST=<name>``
   * - ``ldg_tb_pkg.sv``
     - stimulus knobs, payload tags, the delivery scoreboard and the link-word
       model
   * - ``ldg_tb_qos_pkg.sv``
     - reference buckets of the scheduler, delivery gaps and expected shares
       for the QoS tests
   * - ``ldg_tb_axi_source.sv``, ``ldg_tb_axi_sink.sv``
     - AXI4-Stream packet source and checking sink for one VC
   * - ``ldg_tb_bcast.sv``
     - broadcast source and sink for one end
   * - ``ldg_tb_apb_host.sv``
     - APB4 host with ``read`` and ``write`` tasks
   * - ``ldg_tb_link_monitor.sv``
     - decodes the words each end sends on its PHY port
   * - ``ldg_tb_lset_tags.sv``
     - the ALIGN interval that each lane-set tag names, from the LSET words
       at the transmit ports
   * - ``ldg_tb_lane_check.sv``
     - counts lane-error cycles at a receiving PHY port by the specification's
       rules
   * - ``ldg_tb_cover.sv``
     - covergroups of the test plan's cases (see Coverage)
   * - ``ldg_tb_credit_check.sv``
     - the credit proof's receive region bound, checked beside each end's
       transmit credit unit (see Assertions in simulation)
   * - ``ldg_tb_8b10b_pkg.sv``, ``ldg_tb_phy_channel.sv``,
       ``ldg_tb_link_channel.sv``
     - the PHY and channel model (8b/10b, latency, skew, faults)

Both ends share one link clock of 78.125 MHz, because the ALIGN drops and
repeats of the channel model stand in for the PHY elastic buffer. Each end has
its own 96 MHz user clock, with a different phase, and its own link and user
resets. The channel has a one-way latency of 40 cycles. At ``LANES`` above 1
every lane direction gets a skew of 0 to 16 words drawn from the seed. Clock
correction drops or repeats one word of an ALIGN pair with a probability of
0.05 per pair unless you set ``+CLOCK_CORRECTION=<p>``. A lane's delay moves
only between its nominal value and one word more, so two lanes of a direction
are never more than one slipped word further apart than their skew, which is
the most that the specification lets deskew absorb.

A test can also start a burst up to four words before the word it targets,
and make the elastic buffer drop or repeat the target word whatever its
damage. ``mlane_pair_burst`` undoes each such slip at a later ALIGN pair of
the lane, so the delays stay within the range above plus the one slip of a
trial.
A burst can also be aimed at one sent word: the frame word of a given position
(SOF 0, payload words from 1, END last, counted across the lanes in ascending
order as the far end reassembles them) or the first word of an ALIGN pair, and
started up to ten words before that word or a few words after it. An aimed
burst on an ALIGN pair can come with a drop or a repeat of one ALIGN word of
that pair which the burst leaves whole, as the PHY elastic buffer may make.
On a switching pair that word is the pair's first word.
Clock correction then makes no other slip near the burst. A forced slip that
leaves a lane's delay outside its two values is undone at that lane's next
clean pair, so the spread between lanes stays within the 18 words that deskew
absorbs.

Stimulus
~~~~~~~~

Each VC of each end has a packet source. Packet lengths are drawn at random
between two limits or swept through a range, and ``tvalid`` gaps are random.
Word ``w`` of a packet carries a tag (sending end, VC, packet number and
``w``), so every delivered byte can be traced back to its packet. When a test
asks for it, the source sets ``tuser`` on the last beat of some packets, and it
fills ``tkeep`` below the last byte and on beats without ``tlast`` with random
bits, which the specification allows. Each sink drops ``tready`` at random with
a probability set per test.

Every top-level test also checks the reset edges of both ends
(``ldg_tb_test_reset_cycle.svh``): at every edge the logic of a domain enters
and leaves reset one edge after its reset port, and the user ports are closed
while the user logic is in reset. The port checks of the link-reset tests
count from the registered link reset.

Reference model
~~~~~~~~~~~~~~~

A packet is taken into the model when its first beat is accepted at a transmit
port (``tvalid`` and ``tready`` both high). The sink at the far end must then
deliver, on the same VC:

* every accepted packet exactly once and in order, with the same bytes and
  length;
* ``tkeep`` all ones on every beat without ``tlast``, and on the last beat set
  for exactly the bytes of the packet in that beat;
* ``tuser`` on the last beat exactly for packets that were sent with ``tuser``.

A beat that is withdrawn or changed before it is taken fails the test. Outside
the loss tests, an error end beat on a packet sent without
``tuser`` is a failure. Broadcast messages must arrive in order and at most
once. A message that is missing counts as dropped, and the dropped count must
equal BCAST_DROP of the receiving end.

Replay model
~~~~~~~~~~~~

The directed retry tests (``single_errors``, ``burst_lengths``, ``nack_hit``,
``recovery_hits`` and ``ack_timeout``) predict RETRY at both ends from the
faults they inject, never from the replays the monitor sees. For each fault
the channel model gives the lane and the link cycle at which the damaged word
was sent. The frames the sender had on the line name every damaged word that
lies between a SOF and its END, control and ALIGN words between the rows of a
frame included.

A burst of n words damages the n words sent from that cycle. The channel
model starts a burst at the byte where the receiver's word begins, so on a
lane whose receive port is rotated the end of the word sent before the
target is damaged as well. The word after the burst is damaged too (a late
disparity error or a missing-pair error) when the lane-error reference
counted more lane errors than that. A silent byte damages a frame only in its
SOF, payload or END words, or in an IDLE word inside it. In a control word
with a CRC-8 it drops that word. An ALIGN word that it damages is an ALIGN
slot of the receiving lane once the lane knows P, so deskew still takes the
word out of the stream.

The model then follows the receiver of each direction. A receiver that is not
in recovery enters it at the first damaged frame, and the sender starts one
replay. Until the NACK round trip (twice the channel latency) has passed, the
receiver is surely still in recovery, and a further fault starts a new one
only through a damaged SOF or a damaged replay of frame E, which gives a
range of zero to one replay. After that the specification does not say when
the recovery ends, so a fault within 1,000 cycles of the last one on the same
direction gives a range. The directed tests space their faults 1,500 cycles
or more apart, and they commit RECOVERY_TIMEOUT 1,024 at both ends, so that a
replay delayed by a lost NACK and its repeat cannot meet a second recovery. A
lost ACK or FCT is repaired by the next one because the traffic keeps
flowing.

The test prints each fault with the frames it damaged and its replays, and
RETRY at each end must lie in the sum of the ranges. The sum is one value
unless a fault reached two frames (a burst over an END and the next SOF, for
example), which gives one or two replays, because whether the second NACK
joins the replay of the first depends on the cycle in which it arrives.

``ack_window`` lets A send long packets to B, which sends no frames and
acknowledges at most every 255 cycles (ACK_GAP), so that B's rows are mostly
IDLE and A's window fills. The channel model then sends a chosen word with a
good CRC-8 in place of an IDLE word of B, as a multi-bit error that CRC-8
misses would. The cases are an ACK and a NACK with a new recovery number that
name a frame 32 past A, a NACK inside the window that repeats the last
recovery number received (the one of the NACK before, which A ignored), and at
LANES 4 an ACK that moves A past frames that B has surely received together
with a NACK that names the old A, in a higher and in a lower slot of the same
row. The test checks that the monitor's A and recovery number after the row
are those of the rules, that A replays nothing, and that RETRY stays zero. It
prints the A that taking every number in slot order would give.

``recovery_hits`` places a second damaged word in a later frame while the
receiver is surely in recovery, at payload word 1 to 8, to check that only a
damaged SOF or frame E starts a new recovery there.

``takeover_retry`` makes one end hold unacknowledged frames with nothing on
the line (its ACKs from the far end destroyed, its sources paused) while a
lane into that end sticks, so that no frame is damaged and the automatic
switch alone makes it replay. That end must count one replay and the other,
with no frame outstanding, none.

``ack_timeout`` destroys every ACK from B for ``ACK_TIMEOUT`` plus 190 cycles
in each round. The last ACK let through reaches A within the channel latency,
and the count runs from A's last move. The extra 150 cycles cover A's receive
path and the wait for the next frame boundary, which the specification does
not give. The hold ends long before a second ``ACK_TIMEOUT`` could pass, and
the replayed frames bring a new ACK, so every round is one replay at A and
none at B. The monitor checks that a replay went out in each round.

``sof_hidden`` sends one packet of one payload word at a time from A. A lane
error in payload word 1 puts B in recovery, and the first replay of that
frame (frame E) then reaches B with its SOF hidden: every word of the frame
is damaged, or the SOF arrives as a data word of valid symbols, as a silent
error that clears its K flag would leave it. No frame word follows a damaged
word outside a frame, so B starts no new recovery until ``RECOVERY_TIMEOUT``
(256 cycles at reset) has passed, and its NACK repeats keep the recovery
number that A has already acted on. The packet must reach B's port within
``RECOVERY_TIMEOUT`` plus the 234-cycle recovery target of the first damaged
word, because the recovery that the timeout starts runs like one from a
damaged word. RETRY must be 2 at A (one replay for each recovery number) and
0 at B. The test prints B's NACK rows with their recovery numbers.

``replay_acked`` destroys B's ACKs while A sends three packets, so that A
holds frames that B has all received. A NACK that names A with a new
recovery number then reaches A, and an ACK of every frame follows it 1, 2,
3, 4, 8 or 16 rows later. Both are put in place of IDLE words of B, as in
``ack_window``. The NACK lies in the window and is acted on. RETRY at A must
be 1 when a replayed SOF of A reaches its PHY port after the NACK and 0 when
the ACK moves the replay on to N before that, and RETRY at B must be 0.

``replay_held`` has A commit a new ALIGN interval while VC 0 is backlogged
from A. The first copy of A's request and B's first accept are damaged on
every lane, so the request stays pending for two repeats. A payload word of
A sent just after the first copy makes B NACK, and the test checks from the
line that the NACK reached A before A's first ALIGN word with the new tag.
The replay must wait for that switch, so A's first replayed SOF must follow
it. RETRY at A is read once the NACK has reached A and before the switch,
and must be 0 there, because a replay that waits for a pending switch has
sent no row yet. After the switch it must be 1, and 0 at B.

Loss model
~~~~~~~~~~

The loss tests (``loss_*``) switch the scoreboard to a loss model. A test marks
the packets that the specification allows to be lost, and words of damaged
rows that may arrive changed. Byte 0 of every test packet holds the low eight
bits of its number mixed with its end and VC, and the rest of word 0 holds the
full number, so a packet of 1 to 3 bytes can be named as well. A delivered
packet is matched to the first queue entry whose first bytes it carries and
whose length fits (equal for a good end, no shorter for an error end). The
search stops at the first unmarked entry, because no packet may be passed over
it. An error end with no data is matched to the head. Marked packets passed
over on the way count as missing, and an unmarked packet passed over fails the
test. A lost, duplicated or reordered packet therefore fails the test unless
its loss is allowed, and a duplicate of a 1- to 3-byte packet goes unseen only
if 256 or more packets of its VC are queued behind it. A marked packet may also arrive
intact, or end early with ``tuser`` or an error end beat, provided that every
byte before the end is right outside the damaged words. The order within a VC
is still checked, and every packet outside the marked set must arrive intact.
The test then compares the numbers of missing and error-ended packets with the
counters that the specification names for them.

The reset tests also check the ports of the end in reset at every user clock
edge. While its user domain is in reset, ``o_tx_tready``, ``o_rx_tvalid``,
``o_bc_tx_ready`` and ``o_bc_rx_valid`` must be low from the first edge after
the reset is sampled. While its link domain is in reset, the AXI ports must be
closed from the fourth user edge on, which leaves time for a synchronizer. A
source and a sink in a user-domain reset drop the packet they are in, and a
sink accepts a withdrawn beat while its end is in reset and for 140 link cycles
after the ports reopen.

The link-reset tests compare every count with the rules of the specification
(Lost packets). Both ends count a packet whose end frame was not acknowledged,
so the test first finds which ACKs each transmitter took. It records every ACK
and NACK word at the sending PHY port (both move A) and takes the row as
complete at the far
port after the channel latency, the largest skew of the direction and two
cycles for the channel model's register and byte rotation. At the resetting
end an ACK whose row was complete 24 cycles before the reset was taken, and
one that arrived later may or may not have been. At the far end the same
24 cycles are counted back from the first loss of lock on its lanes, as the
specification states. The resetting end's DROP_TX_RESET is a range over the
ACKs in that window. For the far end the test destroys every ACK that the
resetting end sends in its last 64 cycles before the reset (a silent byte,
so the far end drops it), which leaves no ACK in the far end's window, and
the far end's DROP_TX_RESET is compared with one value. The test fails if an
ACK escapes the hold.

The resetting end must count in DROP_TX_RESET every accepted packet whose end
frame was not acknowledged (the open packet at its port included). Only those
packets may be lost, and every packet that never reached the line with its end
frame must be. Its DROP_RX_RESET must count every packet of the far end that
its receive buffer held and did not deliver in full. The lower bound is the
lost packets with a frame covered by the last ACK that the resetting end sent,
plus those that ended with an error end beat at its sinks. The upper bound
adds the lost packets with a frame whose rows could have reached it before the
reset, because the specification leaves open whether a frame accepted in the
last cycles is stored.

The far end must count in DROP_TX_RESET its packets that were partly sent, or
whose end frame went out without an ACK that it took. The test takes them from
the far end's words on the line when its lanes go quiet and prints every frame
past the last ACK that surely arrived (sequence number, VC, packet, end kind,
and the link cycles of its SOF and end word) and every ACK of the window. A
packet whose rows were taken for sending but never reached the line can't be
seen at the port. If it is lost, it was taken and is due a count. If it was
not taken, it must be sent after the link is back. The test therefore allows up
to 16 further packets per VC after the last one on the line to be lost, and
every one of them that is lost adds one to the expected DROP_TX_RESET. Every
packet of the far end that is lost must be named by one of the two ends'
rules, and the test lists any that is not.

A frame's VC is taken from its SOF and its packet from the first payload word.
Byte 3 of that word is not packet data when the packet has 1 to 3 bytes, so
the number of such a frame is found from byte 0 among the packets still queued
on its VC. A continuation frame of one word whose word is a partial last word
carries zeros in its unused bytes, so it is given the packet open on its VC.
The end frame of a packet is found by its order among the end frames of its
VC, because the line does not show the number of a 1- to 3-byte packet that
has already been delivered.

The far end decodes no row after its first lane loses lock, and a data row
completed within the 24 cycles before that may or may not be decoded. The VCs
that the far end holds open are therefore a range over the frames that ended
in those cycles. The far end's DROP_RX_RESET must equal the error ends at its
own sinks and lie in that range.

``loss_error_end`` stalls B's sink on a packet that B has already ended with
an error end beat and then resets B's user domain before the beat is taken.
In the first case the beat replaces an uncorrectable first row, and B must
count EDAC_FAIL 1 and no DROP_RX_RESET, because the row's count is the
packet's only one. In the second
case two frames of a four-frame packet are stored at B when A's link domain
is reset, which ends the packet with an error end beat and counts
DROP_RX_RESET 1 at B. The user-domain reset that empties it must leave
DROP_RX_RESET at 1, and A counts the packet once in DROP_TX_RESET.

``loss_double_reset`` resets A's link domain twice, the second time 8, 40, 150
or 400 link cycles after the first reset ends (``+RESET_GAP``), while the
counts of the first are due. Both sinks are stalled first with one-frame
packets until every buffer is full and every frame on the line acknowledged,
so every packet lost is a whole packet held in A's transmit or receive
buffer. The counts that A makes before the second reset, summed at its
statistics input, plus its counters after the second reset must equal A's
lost packets (DROP_TX_RESET) and B's lost packets (DROP_RX_RESET), the
counters must equal the counts made after the second reset began, and B
counts nothing. With a gap of 100 cycles or more the test also prints the
two counters read halfway between the resets.

``loss_link_user_reset`` stalls both sinks in the same way, resets A's link
domain and then A's user domain 4 to 24 link cycles after the link reset ends
(``+USER_RESET_AFTER``), so that A's user logic enters reset before, in or
after the cycle in which A's buffers start to settle. The user reset finds
A's buffers already emptied, so A's DROP_TX_RESET and DROP_RX_RESET must equal
A's and B's lost packets, and B counts nothing. The test prints where the user
reset fell against the first settle start of each of A's buffers.

At a user-domain reset the resetting end must count in DROP_TX_RESET exactly
the packets of its own that are lost. Only the packet open at each transmit
port and the three packets accepted last before the reset may be lost, and on
each VC the lost packets must follow every packet delivered whole. Its
DROP_RX_RESET must equal the far end's packets that are lost. Its
DROP_CONTINUATION must lie between the later frames of those packets that
reached it after its ports opened and those that can have been accepted after
the reset ended (64 cycles are allowed from a frame's last row at the port to
its acceptance), because the specification lets a frame accepted in between
be delivered or emptied. The far end counts nothing.

In both kinds of reset the resetting end's drop counters read 600 link cycles
after its ports open again must equal those read at the end of the window.

Errors in the buffers
~~~~~~~~~~~~~~~~~~~~~

Errors are put into the storage arrays of the RAM models (the flop array or the
``memory`` array of each macro in the wrapper's grid) by hierarchical
reference. The product has no injection hook. The testbench computes the
SECDED code of each payload tag as the specification defines it (39 bits per
word in the transmit and retry buffers, and 40 bits in the receive buffer,
where the packet toggle is bit 32 and is tried with both values). It finds a
row by searching the array for the codes of words it has sent and checks that
the word codes lie upwards from bit 0 with the sideband code right above them,
as the VC buffers section specifies. One
flipped bit in a code is a correctable error and two flipped bits in the same
code are uncorrectable, whatever the design's decoder does. A row is damaged
only while the test knows that it is stored and not yet read: with both
buffers held full by a stalled sink, in the retry buffer between a damaged
frame and its replay, or in the receive buffer in the cycle after the row is
written.

Link monitor
~~~~~~~~~~~~

The link monitor reads the words each end sends, lanes in ascending order, and
checks the sending side against the word and frame formats:

* every control word except IDLE, INIT, ALIGN and END has a good CRC-8, and
  every END carries the CRC-16 of its frame;
* a frame has 1 to ``FRAME_WORDS`` payload words, a frame ending with EOF has
  exactly ``FRAME_WORDS`` and the end kind is never 00;
* a broadcast frame has three words, VC 0, the first-of-packet bit and EOP;
* no data word is sent outside a frame.

A frame whose sequence number was already sent is a replay. The monitor follows
the transmit lane map in the ALIGN words. When a lane of the map is quiet
during a frame, words of that frame are lost on the line, so the frame is not
checked, and a data word or END without a frame is accepted until the next SOF.

The monitor also keeps the credit model. An FCT is taken to reach the far transmitter 40 cycles
after it was sent, which is the earliest it can. A new data frame may start
only when the last limit that can have arrived, minus the rows sent on its VC,
is at least ``FRAME_ROWS + 1``. Rows are ``ceil(words / LANES)`` per frame, and
one more for a frame with the first bit, counted once per sequence number. A frame that lost words is charged as a full frame
when it ends with EOF, and otherwise at its replay. Every FCT is checked so that its limit runs at most
``RX_REGION_ROWS - 1`` rows ahead of the rows sent and never falls below the last limit of its
VC since the last link reset. At the end of each test,
after the traffic has drained, the last limit of every VC that carried traffic
must be exactly ``RX_REGION_ROWS - 1`` ahead, so no credit has leaked.

The monitor also keeps the A of each transmitter, its oldest unacknowledged
number, as the specification defines it. ACK and NACK words are kept per lane
row as the far end sent them, and a row is taken 40 cycles after it was sent,
without the words that the test destroyed and with those that it put in their
place. Of each kind the word in the highest slot is used. The ACK moves A if
its number lies in the window from A to N, and then the NACK moves A if its
recovery number differs from the last one received and its number lies in the
window that the ACK left. Every NACK's recovery number is kept. N is the next
new number seen on the line. A link reset starts A and the recovery number
at zero. A new frame that would leave more than 16 frames unacknowledged
fails the test.

Statistics
~~~~~~~~~~

Tests that place many damaged words within one error window (``single_errors``,
``burst_lengths``, ``nack_hit`` and ``recovery_time``) commit ERROR_THRESHOLD
255 at both ends first, because the default threshold would disconnect the
lane after a few of them. ``bursts`` and ``reinit`` keep the default
threshold.

At the end of a test, and between phases where a test says so, all counters of
both ends are read over APB. ``RX_ERROR`` of each lane must equal the count of
the lane-error reference at that port, which applies the lane-error rules of
the specification to the received words (code violations, K flags outside
byte 0, unknown K codes, bad IDLE and INIT words, bad ALIGN CRC-8, missing
ALIGN pairs, and the deskew error of a pair with no ALIGN slot). It finds the
ALIGN slots from the received words as the specification says, with the
interval of the newest tag seen as the gap after each regular pair. It takes
the interval of each tag from the LSET words at the transmit ports of both
ends: a manual request names its tag's interval once the far end accepts it,
an automatic request at once, and a reset of either link domain gives tag 0
the interval 64. The
reference realigns the received words with the byte rotation of the channel
model. It counts from the time the test has seen the lane ACTIVE until the
lane loses lock. Other counters are compared with what the
test caused, as listed per test below. Counters a test cannot predict are
printed and not compared, and the list below says which.

Every counter is driven by its cause in at least one test and read over APB
there against what the test caused, as the table shows.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Counter
     - Driven by
     - Compared with
   * - RX_ERROR, per lane
     - ``single_errors`` and ``bursts`` (lane 0 both ways), and
       ``mlane_lset_damage`` (every lane of LANES 4 both ways)
     - the lane-error reference, in every test and at every lane of both ends
   * - LANE_DISCONNECT, per lane
     - ``reinit`` and ``qos_stats`` (lane 0), ``qos_shares`` (lanes 2 and 3),
       and ``loss_link_reset`` and ``loss_far_reset`` (every lane of the far
       end, which loses lock once on each)
     - one for each lane that the test disconnects, zero on the others
   * - RETRY
     - ``single_errors``, ``burst_lengths``, ``nack_hit``, ``recovery_hits``,
       ``ack_timeout``, ``takeover_retry``, ``sof_hidden``, ``replay_acked``,
       ``replay_held``, ``seq_wrap``, ``recovery_time``, ``bursts``,
       ``qos_stats``, ``loss_edac_correct``
     - at both ends from the replay model in ``single_errors``,
       ``burst_lengths``, ``nack_hit``, ``recovery_hits`` and
       ``ack_timeout``, exactly unless a fault reached two frames (see Replay
       model), 1 and 0 after each takeover in ``takeover_retry``, and exactly
       per trial in ``sof_hidden``, ``replay_acked`` and ``replay_held``. The random and timing tests
       (``seq_wrap``, ``recovery_time``, ``bursts``, ``qos_stats``) keep a
       range.
   * - CRC8_ERR
     - ``single_errors`` (SOF, ACK, FCT and NACK words), ``seq_wrap`` (every
       destroyed ACK), ``qos_stats`` (an ACK and an FCT)
     - the damaged words, exactly
   * - CRC16_ERR
     - ``single_errors``, ``recovery_time`` and ``qos_stats`` (silent bytes in
       payload and END words)
     - the damaged frames, exactly
   * - EDAC_CORRECT
     - ``loss_edac_correct`` (TX, RX and retry buffers)
     - the rows damaged at each end, exactly
   * - EDAC_FAIL
     - ``loss_edac_fail``, ``loss_rx_stall`` and ``loss_rx_stall`` with
       ``+SIDEBAND``, ``loss_error_end``
     - the rows damaged at each end, exactly
   * - DROP_TX_RESET
     - ``loss_link_reset`` and ``loss_far_reset`` (both ends),
       ``loss_user_reset`` (the resetting end), ``loss_error_end`` and
       ``loss_double_reset``
     - the packets whose end frame was not acknowledged, at the resetting end
       a range only over the ACKs of its last 24 cycles and at the far end
       exactly. At a user-domain reset and in the directed cases the lost
       packets exactly (see Loss model)
   * - DROP_RX_RESET
     - ``loss_link_reset`` and ``loss_far_reset`` (both ends),
       ``loss_user_reset`` with and without ``+CONTINUATION`` (the resetting
       end), and ``first_open`` (a first frame into an open packet)
     - at the far end of a link reset the error end beats at its sinks,
       exactly. At the resetting end the lost packets of the far end that it
       held (a range over the frames of its last cycles), and at a user-domain
       reset those lost packets exactly. A packet already ended with an error
       end beat and then emptied counts once (``loss_error_end``), and so does
       each packet lost by two link resets close together
       (``loss_double_reset``). A packet that a first frame ended counts once
       (``first_open``)
   * - DROP_CONTINUATION
     - ``loss_user_reset`` with and without ``+CONTINUATION``,
       ``loss_edac_fail`` (frames that follow an EEP replay) and
       ``first_open`` (the replayed frames of a packet that a first frame
       ended)
     - the frames that arrive with no open packet, exactly in the directed
       cases and as a range over the frames accepted between the end of a
       user-domain reset and the opening of its ports
   * - BCAST_DROP
     - ``qos_bcast`` and ``qos_stats`` (receive FIFO overflow), and every test
       with broadcast traffic
     - the messages missing at the scoreboard, exactly
   * - BABBLE
     - ``qos_babble`` and ``qos_stats``
     - the isolations of the reference buckets, exactly

Watchdog
~~~~~~~~

While a test waits for traffic to drain, it fails when no AXI beat is
transferred for 30,000 link cycles. Every wait for a state, an injected fault
or a commit has its own limit in link cycles, and a test also fails at
4,000,000 link cycles (``+CYCLE_LIMIT=<n>``).

Running the tests
-----------------

``make test`` runs every test of ``dv/tests.list``. To run the top-level tests
alone, use ``python3 scripts/run_tests.py dv/tests.list -k 'top_*'``. A test is
chosen with ``+TEST=<name>`` and its seed with ``+SEED=<n>``. Some tests take a
size, such as ``+PACKETS=<n>`` for ``clean``.

To narrow a failure, ``clean`` also takes ``+LENGTH_MIN``, ``+LENGTH_MAX``,
``+GAP`` and ``+READY`` (percentages), ``+VC_MASK`` (VCs that send),
``+DIRECTIONS`` (1 for A to B, 2 for B to A, 3 for both) and ``+MESSAGES``
(broadcast messages per end). ``+TRACE_FROM=<cycle> +TRACE_TO=<cycle>`` prints
every frame and control word both ends send in that range of link cycles.
``+NO_RTL_ASSERT`` switches the design's assertions off, so that you can see
what the ports do past a failing assertion. No test in the list uses it.

Every test starts from random initial state. The runner builds with
``--x-initial unique`` and ``--x-assign unique`` and runs each test with
``+verilator+rand+reset+2`` and a seed of its own, the CRC-32 of the test's
name, or the seed given by ``+verilator+seed+<n>`` on its line. The seed is
printed with the result, so you can run a failing test again from the same
state. Verilator has two states, so every four-state variable (all design
flops and RAM models) starts at a random value and the explicit X values of
the design at a random constant, while ``int`` and ``bit`` variables start at
zero as the language defines. Because nothing is defined before the first
reset, the top-level testbench switches the design's assertions on only after
four cycles of each clock with both resets held low.
The PHY ports carry power-up values until the registered link reset reaches
them at the second link edge, so the channel model takes every transmitter as
quiet for the first two edges. Its random draws, and with them the lock,
rotation and clock correction of every lane, then depend on the test's seed
alone and not on the initial state.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Builds
     - Stimulus
     - Checks beyond delivery and credit
   * - ``clean``
     - LANES 1 and 4
     - 300 packets per VC each way of 1 to 1,100 bytes, 70% ``tready``, 100
       broadcast messages each way
     - every counter zero, RX_ERROR equal to the reference (zero)
   * - ``lengths``
     - LANES 1 and 4
     - every length from 1 to ``12 * LANES`` bytes four times per VC, random
       ``tkeep`` below the end, then every length within ``8 * LANES`` bytes
       of a full frame, 10% with ``tuser``
     - every counter zero
   * - ``single_errors``
     - LANES 1
     - one damaged word on each of SOF, payload, END, ACK, FCT, ALIGN, IDLE and
       NACK, first as a code violation and then as a silent byte error (A's
       sources pause before the IDLE hit, because a busy link sends no IDLE)
     - RX_ERROR equal to the reference, RETRY at both ends from the replay
       model, CRC16_ERR zero for code violations, and for silent bytes
       CRC8_ERR equal to the SOF, ACK, FCT and NACK hits and CRC16_ERR to the
       payload and END hits
   * - ``bursts``
     - LANES 1
     - bursts of 2 to 4 words at random places on every lane direction, at
       most one per lane in any error window
     - no LANE_DISCONNECT, CRC16_ERR zero, RX_ERROR equal to the reference
   * - ``nack_hit``
     - LANES 1
     - a damaged payload word, then a burst on the NACK it causes, and in half
       the cases on the first NACK repeat too
     - RETRY at both ends from the replay model (a burst on B's NACK inside
       one of B's frames makes B replay too), no LANE_DISCONNECT
   * - ``seq_wrap``
     - LANES 1
     - A to B only, multi-frame packets, every ACK from B destroyed by a
       silent byte until 16 frames are outstanding, in every second round for
       ACK_TIMEOUT plus 300 cycles longer, then ACKs let through, for at least
       eight sequence wraps
     - 16 frames outstanding reached and never exceeded, CRC8_ERR at A equal
       to the ACKs destroyed, RETRY at A between one and three per held round
   * - ``burst_lengths``
     - LANES 1
     - packets of two full frames both ways, bursts of 1, 2, 3 and 4 words
       from payload word 2, each way, twice
     - RETRY at both ends from the replay model, CRC16_ERR zero, no
       LANE_DISCONNECT
   * - ``ack_timeout``
     - LANES 1
     - traffic both ways, every ACK from B destroyed by a silent byte for
       ``ACK_TIMEOUT`` plus 190 cycles, three rounds
     - a replay by A seen on the line in each round, RETRY 3 at A and 0 at
       B, CRC8_ERR at A equal to the ACKs destroyed
   * - ``ack_window``
     - LANES 1 and 4
     - A to B only, ACK_GAP 255, words of B replaced by an ACK and a NACK
       outside the window, a NACK with the last recovery number and, at LANES
       4, an ACK and a NACK in one row
     - A in the monitor as the rules give, no replay by A, RETRY zero at both
       ends
   * - ``recovery_hits``
     - LANES 1
     - packets of two full frames both ways, frame E damaged at payload word
       12 and the next frame with that word at payload word 1 to 8, each way
     - RETRY at both ends from the replay model (a damaged word in a frame
       other than E, and not its SOF, starts no new recovery)
   * - ``sof_hidden``
     - LANES 1 and 4
     - one 4-byte packet at a time from A, payload word 1 damaged, then the
       replay of that frame with every word damaged or with its SOF sent as
       a data word of valid symbols, four trials of each
     - packet at B within ``RECOVERY_TIMEOUT`` (256) plus 234 link cycles of
       the first damaged word, RETRY 2 at A and 0 at B in each trial
   * - ``replay_acked``
     - LANES 1 and 4
     - ACK_TIMEOUT 4,000, three packets from A with B's ACKs destroyed, then
       a NACK that names A with a new recovery number and, 1, 2, 3, 4, 8 or
       16 rows later, the ACK of every frame, both in place of IDLE words of
       B
     - RETRY at A 1 if a replayed SOF of A follows the NACK and 0 if none
       does, RETRY 0 at B, CRC8_ERR at A equal to the ACKs destroyed, A at N
       in the monitor, for every gap
   * - ``replay_held``
     - LANES 1 and 4
     - RECOVERY_TIMEOUT 1,024, VC 0 backlogged from A, A commits ALIGN
       intervals 72 and 64 in turn with the first copy of its request and
       B's first accept damaged on every lane, and a payload word of A
       damaged after the request leaves
     - B's NACK at A before A's switch, A's first replayed SOF after it,
       RETRY at A 0 while the replay waits and 1 after it, 0 at B
   * - ``first_open``
     - LANES 1 and 4, and LANES 8 with VCS 8
     - packets of three and four frames on every VC both ways, and on each VC
       in turn one later frame of a packet of A (the second to the last,
       drawn at random) sent on by the channel with the first bit set and a
       good CRC-8, so that it fails its CRC-16 at B and A replays it as sent
     - the forged SOF replaced on the line, the packet at B ended after its
       frames before the forged one with an error end beat, every other
       packet whole, and per case DROP_RX_RESET 1, CRC16_ERR 1 and
       DROP_CONTINUATION equal to the frames of the packet from the forged
       one on at B, RETRY 1 at A, every other counter zero
   * - ``takeover_retry``
     - LANES 4
     - ACK_TIMEOUT 4,000 at both ends, the highest lane a hot spare, VC 0
       traffic from one end, then its ACKs destroyed and its sources paused,
       lane 0 stuck into it, then the same from B with lane 1
     - a replay seen on the line after each takeover, RETRY 1 at the end with
       frames outstanding and 0 at the other, maps as the takeover gives,
       CRC16_ERR zero
   * - ``reinit``
     - LANES 1
     - loss of lock for 40 cycles on lane 0, then 40 damaged words on lane 0
     - LANE_DISCONNECT 1 at both ends for each, reinitialization time against
       2,343 link cycles, RX_ERROR at B within the threshold plus one and twice
       the threshold plus one for the damaged words
   * - ``standby``
     - LANES 1
     - end B alone commits the standby bit, then end A leaves reset
     - COMMIT_STATUS done, a quiet transmitter while B reports STANDBY, link
       up and traffic delivered
   * - ``recovery_time``
     - LANES 1 and 4
     - VC 0 backlogged with one-frame packets, each word position of a frame
       damaged once by a code violation and each payload position once by a
       silent byte
     - worst recovery against 234 link cycles, CRC16_ERR at B equal to the
       silent bytes, RETRY at A at least the number of damaged words
   * - ``recovery_bursts``
     - LANES 1 (byte rotation random and 0), LANES 4 and 8 with lanes
       alternately at 0 and 16 words of skew, each at full width and with one
       active lane and the rest hot spares (``+ACTIVE=1``)
     - VC 0 backlogged with one-frame packets at the frame limit of the active
       lanes, bursts of 2, 3 and 4 words aimed at every frame word from SOF to
       END, then at every start from ``length - 1`` words before an ALIGN
       pair's first word to two words after it, without a slip and with a
       drop and a repeat of a word of that pair, and with one active lane the
       same on the ALIGN pairs of the hot spares
     - every burst against 234 link cycles, CRC16_ERR at B unmoved by a burst
       without a slip, no replay after a burst on a lane outside the map,
       RX_ERROR equal to the reference, RETRY at A between the trials that
       were resent and twice the trials
   * - ``recovery_switch_pair``
     - LANES 4 and 8 with the skews from A to B listed per test
       (``+SKEWS_AB``), ``ALIGN_INTERVAL`` 255, and 64 at LANES 8. B's
       receive ports take no byte rotation
     - VC 0 of A backlogged with one-frame packets. B commits the highest
       lane as a hot spare and then the full table again, and A accepts and
       sends its switching pair at once. A burst of 2, 3 or 4 words covers
       both words of that pair on each lane that stays active in turn, every
       burst start that covers both (``+SWITCHES``). The channel model finds
       the pair by its switching flag (ALIGN byte 2 bit 6), or, from a sender
       without the flag, as a pair out of the regular pitch. Then A's commit
       is timed so that one row lies between a regular pair and its switching
       pair, the closest that the transmitter sends them, and a burst of 2
       words takes the first regular pair after the switching pair, twice
       (``+RUNS``). Later tries aim up to three rows earlier or one row later
       than the delay from commit to switching pair seen most often
     - the burst hit A's switching pair, every burst against 234 link cycles
       to the first resent beat, CRC16_ERR at B unmoved, one row between a
       regular pair and the switching pair reached twice
   * - ``recovery_switch_slip``
     - LANES 4 and 8 with the skews from A to B listed per test
       (``+SKEWS_AB``), ``ALIGN_INTERVAL`` 64 and 255. B's receive ports take
       no byte rotation
     - VC 0 of A backlogged with one-frame packets. B commits the highest
       lane as a hot spare and then the full table again, and A sends its
       switching pair at once. On each lane that stays active in turn, a burst
       of 2, 3 or 4 words ends directly before that pair or one or two words
       earlier, and the PHY drops the pair's first word (``+SWITCHES``)
     - B's PHY port shows the damaged words, the undamaged words and then the
       pair's second word, every burst against 234 link cycles to the first
       resent beat. Each trial prints where the switching pair lay between
       its regular pairs, B's NACKs and A's resends of frame E
   * - ``apb_smoke``
     - LANES 1
     - register accesses at both ends
     - ID, BUILD, every reset value in the register table, read back of every
       shadow register, unmapped addresses, IRQ_STATUS clear, an unchanged
       commit completing as done
   * - ``mlane_stripe``
     - every LANES, 1 to 8, with VCS and buffer depths across their ranges
     - random skew of 0 to 16 words per lane direction, packets of 1 byte to
       three frames on every VC both ways with random ``tkeep`` and 5% with
       ``tuser``, then packets within one row of two frames, broadcast both
       ways
     - every counter zero, full beats inside packets at LANES 3, 5, 6 and 7
       (design review row 11)
   * - ``mlane_throughput``
     - LANES 4, and LANES 8 with ``+SKEW_SPREAD``
     - VC 0 backlogged with 256-byte packets from A, ready sink, reservation
       255 and babbling threshold 0, clock correction on, a 40,000-cycle window.
       ``+DIRECTIONS=3`` backlogs VC 0 at both ends
     - payload at B's RX AXI port at least 90% of the line rate, ALIGN drops
       and repeats seen, no lane error and no RETRY. The ACK, FCT and NACK
       words sent back, the ACK round trip, the cycles held by a full retry
       window or by missing credit, and the idle cycles of A's transmit port
       are reported (rows 8, 9 and 15)
   * - ``mlane_hot_spare``
     - LANES 4
     - highest lane made a hot spare by one commit at A, VC 0 backlogged both
       ways, loss of lock on active lane 1 from A to B, then a stuck active
       lane 0 from B to A, then lane 0 released
     - takeover against 312 link cycles for each failure, reinitialization of
       lane 1 against 2,343, each failed lane back as a hot spare, ends agree
       on the lane set (rows 14 and 16)
   * - ``mlane_degrade``
     - LANES 4
     - random traffic both ways, lanes 3, 1 and 0 stuck one after another
       until one lane is left, then all released
     - each failed lane dropped at both ends, all four active again once
       released with no link-down event at either end while they rejoin,
       nothing lost
   * - ``mlane_cold_spare``
     - LANES 4
     - highest lane made a cold spare from A, promoted by one commit, then the
       same for lane 0 from B
     - cold spare powered down at both ends, promotion done and the lane
       active at both ends
   * - ``mlane_one_way``
     - LANES 4
     - highest lane outbound only from A, loss of lock on it, lane 0 turned to
       inbound only at A, then both ways again, each by one commit
     - B's transmitter quiet on the inbound-only lane, reinitialization of the
       one-way lane against 2,343 link cycles, maps as committed (row 12)
   * - ``mlane_lset_damage``
     - LANES 4
     - lanes 2 and 3 swapped five times from A under traffic, with A's
       request header, roles word and directions word, then the interval word
       of B's accept and then B's accept damaged on every lane, then both ends
       asking at once with A's refusal damaged on every lane
     - every targeted word damaged, every swap done, the master's request
       done and the other refused, maps as committed, ends never apart on the
       lane set for more than 2,000 cycles (row 6)
   * - ``mlane_fail_in_change``
     - LANES 4
     - a manual swap from A as lane 0 sticks from A to B, then a manual swap
       from B as lane 1 sticks from A to B
     - commit done or refused, and in both cases the lane set that the
       specification gives (rows 5 and 6)
   * - ``mlane_manual_both``
     - LANES 4
     - both ends commit different lane tables in the same cycle, once with A
       as master and once with B
     - the master's commit done and the other refused, the master's table in
       force at both ends
   * - ``mlane_equal_masters``
     - LANES 4
     - both master bits left at 0. Both ends commit different tables in the
       same cycle, once with B's table the lower and once with A's, then
       both commit the same table, before and after two changes from A
       alone that move A's tag on. Lane 1 then loses lock in both
       directions, and later lane 0 does while both ends commit
     - the commit of the lower table done and the other refused, for equal
       tables the commit with the lower tag done (both refused on equal
       tags), LANE_TABLE the same at both ends, each failed lane replaced by
       the lowest hot spare and back as a hot spare, and during the second
       failure B's commit refused and A's done or refused (rows 5 and 6)
   * - ``mlane_rejoin``
     - LANES 4 and 8 with ``+SKEW_SPREAD``
     - random traffic both ways. Every lane in turn fails (stuck, or losing
       lock, alternately from A and from B), is dropped, and is held down
       until the link is up again at both ends. It is then released and
       rejoins the active set. Then the highest lane is made a hot spare,
       active lane 1 loses lock from B to A and the spare takes over, lane 1
       is released and comes back as a hot spare, and one commit from B
       makes every lane active again
     - in each rejoin, in the return of lane 1 and across each commit: no
       link-down event at either end, CRC8_ERR, CRC16_ERR and LANE_DISCONNECT
       zero, no lane error on the lane that came back, no automatic request
       refused other than the loser of a collision, the number of LSET
       accepts, and RETRY zero, or at most one in a rejoin, which is an
       automatic switch and is followed by a replay from the oldest
       unacknowledged frame. In the takeover at most one link-down event per
       end
   * - ``mlane_limit_stall``
     - LANES 8 with ``+SKEW_SPREAD``
     - VC 0 backlogged both ways with 256-byte packets, lanes 0 and 1 active
       and the others hot spares, then lane 1 made a hot spare (frame limit
       from 64 to 32 words) and made active again, each by one commit at A
     - stall of VC 0 at both RX ports against 156 link cycles, link up
       throughout, no replay and no lane error
   * - ``mlane_join_switch``
     - LANES 4 and 8, with ``+JOIN_SKEW_LANE`` naming the highest lane, and
       manual switches and takeovers as separate tests (``+VARIANTS``). At
       LANES 8 the manual switches from A and from B are separate tests
     - the lower half of the lanes active and the rest hot spares, random
       traffic both ways. In each trial the highest lane loses lock and
       initializes again, and a lane-set switch is timed to start 1 to 20
       rows after the regular ALIGN pair that is the joining lane's first or
       second at the far end. The switch is a manual commit (a swap of an
       active lane and a hot spare) or an automatic takeover after a loss of
       lock, from either end. After a trial that reaches an offset not
       reached before, the joining lane is made active by a commit and
       carries traffic for ten ALIGN intervals, and then it is a hot spare
       again
     - every offset reached for every kind of switch, no lane error on the
       joining lane, LANE_DISCONNECT one for each lane that lost lock, no
       link-down event and no replay around a manual switch and while the
       joining lane is active, at most four replays per end after a takeover
       (the specification gives no count)
   * - ``mlane_takeover``
     - LANES 2, 3, 4, 5 and 8. At LANES 2 (one active lane and the spare)
       ``+INTERVALS=40,255``, and the LSET aims are left out. The IDLE test
       at LANES 4 runs only the stuck-on-IDLE trials at eight points of the
       interval (``+KINDS=2 +AIMS=10 +STUCK_WORDS=8 +WORD_STEPS=8``), with
       traffic offered with 60% gaps (``+GAP_PERCENT=60``)
     - VC 0 backlogged both ways with 256-byte packets, the highest lane a
       hot spare. For ALIGN_INTERVAL 40, 64 and 255 in turn (committed at
       both ends at once), and for loss of lock and for a stuck lane, one
       active lane fails at each of 19 aimed instants: its SOF, a data word
       in the middle of a frame and its END word, the rows 0, 1, 2, 3, a
       quarter, a half and three quarters of the interval and the last two
       rows before the next ALIGN pair, the LSET request of a manual swap at
       A leaving A and reaching B and the answer leaving B and reaching A, and
       a replay (its first SOF, the middle of its first frame and its second
       frame) after a burst on another lane. Three more trials stick the lane
       on the next data word, END word and ACK word at its receiving port
       after a regular pair (``+STUCK_WORDS``, IDLE as a fourth). The failing lane and direction
       change from trial to trial, and the failed lane comes back as the
       spare before the next trial. A failing lane that carries no SOF or
       END for 1,000 link cycles, as when every frame of a steady stream
       starts on another lane, fails at its word in the row of the next SOF
       or END on another lane
     - takeover of every trial against 312 link cycles, with the worst per
       interval for loss of lock and for a lane stuck on a data word, a
       control word and IDLE printed. A lane stuck on IDLE is held to the
       limit only in the IDLE test, and elsewhere printed only, LINK_CFG read back and the spacing of
       the regular pairs sent by each end equal to the interval, the failed
       lane replaced by the spare at both ends and back as the spare,
       LANE_DISCONNECT one at each end on the failed lane and zero
       elsewhere, RX_ERROR of every other lane as the reference, a swap
       commit done or refused, nothing lost. RETRY is printed and not
       compared, because the specification gives no count
   * - ``mlane_stuck_ack``
     - LANES 4, one test with ``+STUCK_WORD=ACK`` and one with ``NACK``
     - ALIGN_INTERVAL 255, every lane active, 1- to 4-byte packets on every VC
       both ways so that every frame is one row of three words. Lane 3 from B
       to A (or the lane named by ``+STUCK_LANE``) freezes on an ACK (or NACK)
       word of B and stays frozen until A has sent 96 frames past the stuck
       number, or for 6,000 cycles. The SOF of the frame one below the stuck
       number is damaged from A to B when A sends it 64 frames later. For a
       NACK, the frame that A sends again on the stuck NACK is damaged too
     - the port repeats a good ACK (or NACK) word with its K flags, A sends
       its 64th frame past the stuck number while the lane is frozen and then
       reaches 96, A sends a new frame within 100 cycles of an ACK of B from
       another lane that leaves it room, and starts a replay within 100
       cycles of a NACK of B with a new recovery number that names a frame in
       its window, every replay of A has a cause of its own, RETRY at A at
       least the replays seen and at most the causes, LANE_DISCONNECT one on
       the stuck lane at each end, RX_ERROR of every other lane as the
       reference, no drop counted, every packet delivered once and in order
   * - ``mlane_pair_burst``
     - LANES 4 (four runs) and 8, skews from A to B set per run with
       ``+SKEWS_AB``
     - VC 0 of A backlogged with 256-byte packets. On every lane in turn a
       burst of 2 to 4 words over both words of an ALIGN pair, starting 0, 1
       or 2 words before the pair, first with no elastic event, then with the
       PHY dropping the first word of the damaged pair, then repeating it. A
       forced slip is undone at a later pair of the lane
     - the first payload word sent on the lane after the pair at B's AXI port
       within 234 link cycles of the damage, worst printed for each elastic
       case, RX_ERROR as the reference, no LANE_DISCONNECT
   * - ``mlane_spare_lag``
     - LANES 8 (four runs) and 4, delays from A to B set per run with
       ``+SKEWS_AB``
     - lane 0 active and lane 1 its hot spare at both ends, the other lanes
       off, VC 0 of A backlogged with 256-byte packets. A damaged SOF, and
       bursts of 2, 3 and 4 words from a SOF, on lane 0, six of each,
       alternately in the first and the second frame of a packet
     - the first resent beat at B's AXI port within 234 link cycles of the
       damage, RX_ERROR as the reference, no LANE_DISCONNECT
   * - ``mlane_far_reset``
     - LANES 4 and 8 with ``+FAR_KIND=0`` (automatic) and ``1`` (manual),
       LANES 4 with ``2`` (tags) and ``3`` (one-way lane)
     - B is the master, random traffic on every VC both ways. B sends a
       request that takes one lane out of the full set, automatic after a
       loss of lock from A to B or manual, and resets its link domain 6 to
       90 cycles after the request left (8 spacings for the automatic
       request, 16 for the manual one). With ``2`` B makes a hot spare
       (tag 1), A commits the full table, B resets, and B's first request
       after the reset takes the lane out again with tag 1, once manual and
       once automatic. With ``3`` B resets while one lane, each but the
       last in turn, is outbound only from A, so that lane stays ACTIVE at
       A while the others bring B's link-reset flag
     - LANE_TABLE of the reset LANE_CFG at both ends after each reset, a
       commit of the full table done or refused at each end within 8,000
       cycles, then a hot spare made by commit that takes over when lane 0
       fails and the full table again. With ``2``, an accept of B's first
       request after the reset followed by an ALIGN pair of A with its tag,
       and LANE_TABLE agreeing with it at both ends. Every packet accepted
       once the link is up again is delivered once and in order, and nothing
       is dropped after the counts of the reset are made
   * - ``mlane_retired_reset``
     - LANES 4 with ``+RESET_END=B`` (far end) and ``A``, and with B and
       ``+RETIRE=SPARE``. LANES 8 with B, A, and A with ``+RETIRE=SPARE``
     - random traffic on every VC both ways. The highest lane is turned off
       by a commit at A, with the same table written at both ends, and then
       stuck for good in both directions. With ``+RETIRE=SPARE`` the next
       lane down is made a hot spare and takes over when the highest lane
       sticks. The link domain of B, or of A, is then reset under traffic
     - a new beat at both RX AXI ports within 2,655 link cycles (a
       reinitialization of 2,343 and the takeover of 312) of the first lane
       ACTIVE at either end after the reset, with no commit by software, and
       LANE_TABLE at both ends with every lane active but the stuck one, which
       is a hot spare. If no beat comes within 12,000 cycles, the lane states
       and LANE_TABLE are printed and a commit at A of the table without that
       lane must bring traffic back
   * - ``mlane_dead_power_up``
     - LANES 4 with lane 1 and LANES 8 with lane 6 (``+DEAD_LANE``)
     - the lane is held without lock at both ends from before either end
       leaves reset, and random traffic on every VC both ways starts as the
       resets end
     - a beat at both RX AXI ports within 2,655 link cycles of the first lane
       ACTIVE at either end, with no commit by software, the link up with the
       dead lane left out of both maps, LANE_TABLE at both ends with the dead
       lane a hot spare, and every packet delivered once and in order
   * - ``loss_edac_correct``
     - LANES 1 and 4
     - A to B on VC 0 and 1 with B's sink stalled until both buffers are
       full, single-bit errors in data and sideband codes of stored rows in
       B's RX buffer and A's TX buffer, three rounds, then single-bit errors
       in the retry-buffer row of frames damaged on the line before their
       replay
     - every packet intact, EDAC_CORRECT at each end equal to the rows
       damaged there, EDAC_FAIL zero, credit fully returned
   * - ``loss_edac_fail``
     - LANES 1 and 4
     - as ``loss_edac_correct`` with double-bit errors: a middle row and a
       last row in the RX buffer, a row of a packet not yet sent in the TX
       buffer, the first row of a replayed frame in the retry buffer, then a
       full-rate run on every VC
     - each damaged packet ends as the specification says (error end beat in
       place of the RX row, ``tuser`` right after the TX row, ``tuser`` at
       the end of the replayed frame), EDAC_FAIL at each end equal to the rows
       damaged there, DROP_CONTINUATION at B equal to the frames left in the
       packets cut by an EEP replay, no packet missing, credit fully returned
   * - ``loss_rx_stall``
     - LANES 1 and 4
     - B's sink stalled: a double-bit error in the first row of a three-frame
       packet as soon as it is written, then in the only row of a one-row
       packet with a long packet behind it; with ``+SIDEBAND`` instead
       uncorrectable sidebands in the last row of one packet and the first
       row of the next
     - all rows of the damaged packet freed while the sink stalls (credit
       within one row of the region), error end beats in place of the damaged
       rows, the packet after them intact, EDAC_FAIL equal to the damaged rows
   * - ``loss_link_reset``
     - LANES 1, 3 and 4
     - traffic both ways on every VC, the link domain of one end
       (``+RESET_END``) reset for 150 link cycles, with every ACK it sends
       in its last 64 cycles before the reset destroyed, a read of RETRY
       during the reset and of LINK_STATUS in the first user cycle after it;
       ``+BROADCAST`` adds broadcast traffic
     - AXI ports closed during the reset, pslverr and zero for the read
       during it, no pslverr after it, every packet of the resetting end
       whose end frame was acknowledged delivered, both ends'
       DROP_TX_RESET and DROP_RX_RESET as described under Loss model and
       complete 600 cycles after the ports open, no lost packet that neither
       end counts, LANE_DISCONNECT 1 on every lane of the far end and 0 at the
       resetting end, packets accepted after the link is back delivered
       exactly once in order, full credit and clean counters after the window
   * - ``loss_far_reset``
     - LANES 1 and 4
     - as ``loss_link_reset`` at end A, started while both ends are in the
       middle of a data frame
     - as ``loss_link_reset``
   * - ``loss_link_reset`` with ``+NO_ACK_HOLD``
     - LANES 4
     - as ``loss_link_reset`` without destroying ACKs
     - as ``loss_link_reset``, with the far end's DROP_TX_RESET a range over
       the ACKs of its 24 undecided cycles
   * - ``loss_user_reset``
     - LANES 1, 3 and 4
     - traffic both ways, the user domain of one end reset for 20 user
       cycles, reads of ID and of a shadow register in the first user cycle
       after it; ``+BROADCAST`` adds broadcast traffic and checks the
       broadcast port
     - AXI ports (and the broadcast port with ``+BROADCAST``) closed during
       the reset, ID and the shadow register's reset value read back, no
       lane disconnect, retry or CRC error, at most the open packet and the
       last three accepted lost per transmit VC and none before a packet
       delivered whole, DROP_TX_RESET and DROP_RX_RESET of the resetting end
       equal to its own and the far end's lost packets, DROP_CONTINUATION in
       its range, no drop count at the far end, packets accepted after the
       ports reopen and packets of the far end first sent after that
       delivered, full credit and clean counters after the window
   * - ``loss_user_reset`` with ``+CONTINUATION``
     - LANES 1 and 4
     - a packet of four frames on VC 0, its source held after one frame (with
       the receiving sink stalled) and then after two frames (with the sink
       running), the receiver's user domain reset for 20 user cycles, then
       the rest of the packet and one more packet
     - DROP_CONTINUATION at the receiver equal to the frames that arrive
       after the reset (3, then 2), the cut packet missing, the next packet
       intact, DROP_RX_RESET 1 at the receiver and zero at the sender,
       DROP_TX_RESET zero at both ends, no link error, full credit after both
       rounds
   * - ``loss_user_reset`` with ``+TAIL``
     - LANES 4, and 8 with VCS 8 and RX_FRAMES 2
     - with B's sink stalled, a filler packet of one frame on VC 0 of A,
       then a packet whose first frames use the credit A has left, so that
       its end frame of 1 to 32 bytes waits. B's sink then runs, and B's user
       domain is reset so that the end frame's END word reaches B's PHY port
       7 to 21 link cycles after edge E, held 4 to 12 user cycles
       (``+HOLD_LOW`` and ``+HOLD_HIGH`` split the lengths over three
       tests), 135 rounds in all
     - nothing of the cut packet delivered after the reset, DROP_RX_RESET 1
       and DROP_CONTINUATION 0 or 1 at B in every round, both values seen
       over the sweep, no drop count at A, no link error, the fillers and the
       packets after the sweep delivered, every cut packet missing
   * - ``loss_error_end``
     - LANES 1 and 4
     - B's sink stalled. An uncorrectable first row of a three-frame packet,
       then two frames of a four-frame packet stored at B and A's link domain
       reset, each followed by a user-domain reset of B before the error end
       beat is taken
     - error end beat presented at the stalled sink, EDAC_FAIL 1 and
       DROP_RX_RESET 0 at B in the first case, DROP_RX_RESET 1 at B after the
       link reset of A and still 1 after the user-domain reset in the second,
       DROP_TX_RESET 1 at A, both packets missing and the next delivered
   * - ``loss_double_reset``
     - LANES 4
     - both sinks stalled with packets of one frame at most until every
       buffer is full, then two link-domain resets of A, the second 8, 40,
       150 or 400 link cycles after the first ends (``+RESET_GAP``)
     - counts made before the second reset plus A's DROP_TX_RESET and
       DROP_RX_RESET after it equal to the lost packets of A and of B, the
       counters equal to the counts made after the second reset began,
       nothing counted at B, packets after the resets delivered
   * - ``loss_link_user_reset``
     - LANES 4
     - both sinks stalled until every buffer is full, then a link-domain
       reset of A and a user-domain reset of A 4 to 24 link cycles after it
       ends (``+USER_RESET_AFTER``)
     - A's DROP_TX_RESET and DROP_RX_RESET equal to the lost packets of A and
       of B, nothing counted at B, packets after the resets delivered
   * - ``qos_throughput``
     - LANES 4
     - VC 0 of A backlogged with 256-byte packets, then VC 0 both ways, then
       one-row packets, 1-byte packets, and every VC both ways with 1 to 16
       bytes beside broadcast messages offered back to back at both ends
     - payload rate one way against 90% of the line rate, and both ways too
       with ``+BOTH_WAYS``, new frames per link cycle of one-row and one-word
       frames printed, every counter zero (clock correction causes no lane
       error and no retry)
   * - ``qos_babble``
     - LANES 4
     - per VC by its number modulo 4: a backlogged babbler (reservation 16,
       threshold 512 words), a backlogged VC with detection off, and two VCs
       fed at half their reservations. Broadcast from A backlogged with
       reservation 1 and threshold 30 words. The babbler's flag is later
       cleared at A, between two polls of ISOLATION.
     - the isolation rule at every new frame of an isolated channel (see
       below), ISOLATION and BABBLE equal to the reference buckets, no other
       VC isolated, the babbler's flag read right after its clear equal to
       the reference unless its bucket is within a frame and the start
       allowance of the threshold, then isolated again
   * - ``qos_live``
     - LANES 4
     - every VC backlogged both ways with 256-byte packets. Priorities set by
       VC number and restored, with reservations that fill the link, then
       reservations changed and restored, then the top lane retired to hot
       spare and brought back, then lane 0 likewise, each commit at both ends.
     - stall of every VC across each reservation and lane-set change against
       156 link cycles, the gap across each priority change against the wait
       that the scheduling rules allow (see below), lane maps in LINK_STATUS
       at both ends
   * - ``qos_shares``
     - LANES 4
     - every VC of A backlogged, reservations in proportion to the VC number
       plus one and summing to 7/8 of the link, priority by VC number. Then
       time slots, then the top two lanes lost one by one in both directions.
       Packets are 256 bytes, or 1 to 1,100 bytes with ``+MIXED``.
     - payload rate of each VC against the reference share within 0.05 words
       per cycle plus 5%, the top VC's frames inside its 16 slots of each
       rotation, no frame from a VC with an empty slot mask, LANE_DISCONNECT
       of the lost lanes
   * - ``qos_reconfig``
     - LANES 4, and LANES 2 with VCS 1 and the smallest buffers
     - random commits at random ends while traffic runs both ways: priorities,
       reservations, thresholds, slot masks, slot period, broadcast
       reservation and threshold, error threshold, and lane roles at both ends
       with at least the lanes that a full frame needs
     - every commit done, lane maps in force at both ends, every counter zero
       except BABBLE, which is printed
   * - ``qos_bcast``
     - LANES 4
     - data on every VC both ways, 300 broadcast messages each way offered
       back to back, with the receivers ready in every cycle, then in 3% of
       cycles, then in every cycle again
     - losses equal to BCAST_DROP, overflow reached at both ends, transmit
       backpressure seen at both broadcast ports
   * - ``align_damage``
     - LANES 4 and 8, each at ``ALIGN_INTERVAL`` 64 and 255
     - single-frame packets both ways. On every lane from A, one word at a
       time between frames 2, 3 and 4 words before the lane's ALIGN pair, then
       one frame data word at each position of a lane, reads K28.1 with a code
       violation on every byte (``i_phy_rx_k`` 4'b0001)
     - RX_ERROR at B one per damaged word and equal to the reference, no
       link-down event and no LANE_DISCONNECT at either end, the next new beat
       after a word between frames and the first resent beat after a frame
       word within 234 link cycles
   * - ``align_interval``
     - LANES 4 and 8
     - random traffic both ways. A commits ``ALIGN_INTERVAL`` 40, 48, 56, 255
       and 64 in turn at its end alone, then B does the same, with 6,000 link
       cycles after each commit
     - each commit done, LANE_INTERVAL at both ends the new interval and the
       pairs of both ends at it, RX_ERROR and LANE_DISCONNECT zero at both
       ends after every phase, no link-down event
   * - ``align_lengthen``
     - LANES 1 with words 38 to 42 and with word 40 alone (``+POSITIONS``),
       LANES 4 with words 38 to 42 and with word 40 alone, LANES 8 with words
       38 to 42, the skews from A to B listed per test. B's receive ports take
       no byte rotation
     - VC 0 backlogged both ways with one-frame packets, ``ALIGN_INTERVAL``
       40 at both ends, then 255 committed at A. The first interval at 255
       follows the first regular pair that carries the tag of A's LSET
       request, or, where LANE_INTERVAL reads zero and A's commit acts alone,
       the pair right after which A commits. The word that A sends on a lane
       at the given word after that pair's load gets a code violation on
       every byte, every lane in turn. A trial counts only when A's next
       regular pair came 257 rows after that pair, and A goes back to 40
       after each trial
     - A's commits done, no LANE_DISCONNECT and no link-down event at either
       end, RX_ERROR 1 on the damaged lane at B and 0 on every other lane at
       both ends, the first resent beat at B within 234 link cycles of the
       damage, CRC16_ERR at B unmoved
   * - ``align_missing``
     - LANES 4 and 8, ``ALIGN_INTERVAL`` 64, ERROR_THRESHOLD 3 in a window of
       3,000 cycles at both ends, B's receive ports without byte rotation,
       the skews from A to B listed per test
     - one-frame packets on VC 0 both ways. The four words of two regular
       ALIGN pairs in a row that A sends on one lane reach B as data words
       with valid symbols, every lane in turn, twice, with no ALIGN drop or
       repeat. The ``_dmg`` tests instead damage every byte of all four
       words, of the words of one pair, or of one word of each pair
       (``+PATTERNS``), with drops and repeats on. The ``_one`` tests send
       the two words of one pair as data words, with ERROR_THRESHOLD 1
     - B's transmitter on the lane quiet within 2 * 64 + 9 words of the first
       replaced word at B's port, plus 4 link cycles, LANE_DISCONNECT 1 at B
       on the lane, RX_ERROR of the lane at least one per missing pair and
       damaged word up to the fourth error (where the threshold disconnects)
       and at most two more for deskew errors, no error or disconnect on
       other lanes, the lane back in the set at both ends. In the ``_one``
       tests RX_ERROR 2 (the missing pair and its deskew error) and the lane
       quiet at B within 64 words plus 4 link cycles
   * - ``qos_stats``
     - LANES 4
     - a 2-word burst and a silent byte in payload words from A, silent bytes
       in an ACK and an FCT from B, broadcast receive overflow, a reservation
       of 8 for VC 0 of A, then a loss of lock on lane 0
     - RX_ERROR equal to the reference, RETRY 2 or 3 at A and 0 at B,
       CRC16_ERR 1 at B, CRC8_ERR 2 at A, BCAST_DROP equal to the losses,
       BABBLE 1 at A, every counter zero after a write clears it, then
       LANE_DISCONNECT 1 at both ends. EDAC_CORRECT, EDAC_FAIL,
       DROP_CONTINUATION, DROP_TX_RESET and DROP_RX_RESET are driven by the
       ``loss_edac_*`` and ``loss_*_reset`` tests instead.

Measuring the targets
---------------------

Recovery time is measured from the link cycle in which the damaged word is
presented at the receiving PHY port (the channel model reports it) to the
first beat, at the RX AXI port, of the packet that the damaged frame carried.
The damaged frame is found from the time and lane at which the word was sent,
and its first payload tag names the packet. Because every packet in
``recovery_time`` is exactly one frame, that beat is the first beat of the
resent data. The test prints each position and the worst, and fails when the
worst is above 234 link cycles. At ``LANES`` above 1 the channel model can
target the n-th payload word of a lane only, so the test sweeps every lane and
every per-lane index and prints the frame position that each one hit. A word
kind that never appears on a lane within 3,000 cycles is skipped and counted.

``mlane_pair_burst`` times each burst from the first damaged word at the
receiving PHY port to the first payload word that A sent on the damaged lane
after the first word of the ALIGN pair, at B's RX AXI port. A burst that hits
only the pair need not cost a replay, and the figure is then the delay of that
word through a lane that kept its place in the set. ``mlane_spare_lag`` times
each burst to the first resent beat, the first payload word of the first frame
that A sends again after the damage. A burst on a rotated port also damages the
END of the frame before a SOF (see Limits of the testbench), and that frame is
then the first one resent. Both tests find the word by its payload tag.
``recovery_bursts`` times bursts of 2 to 4 words the same way, from the first
damaged word at B's PHY port, but to the first beat at the RX AXI port of the
first frame that A sends again after the burst, which is frame E. Every packet
is one frame at the frame limit of the active lanes, so that beat is the
first beat of the resent data. When B sends no NACK within 600 cycles of the
burst, nothing was resent, and the trial is timed to the first beat of the
first frame that A sent after the burst instead. After each trial the test
reads B's CRC16_ERR and A's RETRY. Each trial prints its lane, skew, byte
rotation, aim, slip and time, the cycles after the damage at which B sent its
NACK and A its first resent SOF, and the two counts. The test prints the worst
trial of each group (aim, burst length and slip) and fails when any trial is
above 234 link cycles. A slip that the byte rotation leaves no whole word of
the pair for (a burst that covers both ALIGN words at the port) is not made,
and the trial counts as one without a slip.
``recovery_switch_pair`` and ``recovery_switch_slip`` time their bursts in
the same way, and their packets are one frame at either lane set.

Payload rate is the number of packet bytes delivered at B's RX AXI port within
the measuring window, over the bytes that the active lanes carry in the same
window (4 bytes per lane per link cycle). The window starts 3,000 cycles after
the traffic does. Bytes count when the packet's last beat is taken, so the
figure is exact to one packet.

Takeover time is measured from the link cycle in which the failure reaches
the receiving PHY port (the first cycle of loss of lock, or the first cycle
of a port frozen on a data word) to the first beat at the RX AXI port whose
first word was last sent by the far end no earlier than 40 cycles before the
failure. Such a word reached the receiving port after the failure, so the
beat carries data that had to cross the failed link. Only VC 0 sends, with
256-byte packets, so every frame uses every active lane.

``mlane_takeover`` aims each failure at a word of the failing lane. Before
each trial it times, on every lane of the failing direction, the first word of
an ALIGN pair from the transmit port to the receiving port, because a lane
that has locked again may have another byte rotation. It then fails the lane
in the cycle in which the aimed word reaches the receiving port. A stuck lane
freezes on that word, whatever its kind, and loss of lock starts after it.
The trials on a chosen word kind instead arm the channel model to freeze on
the next port word that holds it. The port word is the sent word moved by the
lane's byte rotation, so the pattern is rotated the same way, and IDLE is
matched only after another IDLE, so that the repeated word is a whole IDLE
word. Such a failure starts one cycle after the frozen word, with its first
repeat. A trial is counted under the kind of word that the receiver sees
repeated. Each trial also prints the cycle in which the receiving end's
transmitter goes quiet on the failed lane, which is its disconnect.

With the seeds of the test list, the tests of ``make test`` measure these
worst takeovers, in link cycles against the limit of 312. The IDLE column of the
sweeps counts the aimed trials that left the lane repeating IDLE, which are
printed only. The IDLE test has only that column.

.. list-table::
   :header-rows: 1

   * - Test
     - ALIGN_INTERVAL
     - Loss of lock
     - Stuck on data
     - Stuck on a control word
     - Stuck on IDLE
   * - ``top_mlane_takeover_l2``
     - 40, 255
     - 236, 240
     - 218, 204
     - 212, 252
     - 235, 220
   * - ``top_mlane_takeover_l3``
     - 40, 64, 255
     - 277, 248, 304
     - 233, 307, 258
     - 222, 214, 207
     - 251, 235, 198
   * - ``top_mlane_takeover_l4``
     - 40, 64, 255
     - 305, 252, 307
     - 289, 317, 254
     - 206, 211, 314
     - none
   * - ``top_mlane_takeover_l5``
     - 40, 64, 255
     - 299, 241, 306
     - 215, 305, 259
     - 202, 197, 197
     - 245, 208, 206
   * - ``top_mlane_takeover_l8``
     - 40, 64, 255
     - 292, 237, 283
     - 275, 283, 239
     - 184, 190, 296
     - none, 181, 183
   * - ``top_mlane_takeover_idle_l4``
     - 40, 64, 255
     - 
     - 
     - 
     - 201, 197, 193

Every figure above 312 that is held to the limit comes from a failure during
a manual lane-set exchange (an LSET aim). The end that sees the failure sends
its automatic request only once its own manual request has been answered, or
once the far end's ALIGN rows name the set that it has just accepted, so the
request leaves about 100 cycles later than the budget allows.
Clock correction can move a lane's delay by one word after the timing, so a
failure can land one word off its aim. Every trial
prints the kind of word that was at the port, the takeover time, and the
cycles after the failure of each LSET word and each end's switching ALIGN
pair, as seen at the transmit ports. Before each trial the test rearms the
reference lane checks and clears the counters, so that the lane errors of every
lane other than the failed one are compared in every trial.

``mlane_stuck_ack`` fixes the byte rotation of the stuck lane at 0 from the
start, because a port that repeats a rotated word would show the receiver a
mix of two sent words. B sends a frame of one row in slots 0 to 2 and places
an ACK that is due in the same row in slot 3, and an ACK with no frame in
slot 0. The stuck lane is therefore lane 3 by default, the only slot above 0
in which an ACK word is sure to come by. The channel model freezes the lane at
the first ACK (or NACK) word presented at A's port, and the test checks in
every cycle of the hold that the port repeats that word with K flags
``0001``, no code violation and no loss of lock.

The stuck word names the number X. A has at most 16 frames outstanding, so
when A sends frame X - 1 of the next round, 64 frames past X, it has moved at
least 48 past X and X lies inside its window again. The test counts the new
frames that A sends from X on while the lane is frozen, prints the count at
the disconnect of the lane at A (A's transmitter on the lane going quiet) and
at the 64th frame, and fails when A has not sent 64 frames past X within
6,000 cycles of the freeze. The SOF of that 64th frame is damaged on the line
from A to B. A design that took the repeated word then would acknowledge, or
for a NACK replay past, a frame that B never received, and A's window would
stop, so the test also fails when A has not reached 96 frames past X by the
end of the hold. For a NACK the test draws the NACK with a damaged SOF from A
to B, then damages the first SOF that A sends again on it, so that B starts a
new recovery for the same number. A design that takes repeats then sees the
older recovery number on the stuck lane after each new one and acts on it
again.

A stuck word must not hide the good control words of the other lanes either.
The test collects B's ACKs on the other lanes and its NACKs with a new
recovery number from B's transmit port. Once such an ACK can have reached A
(86 cycles after it was sent) and leaves A room for a new frame, A must send
one within 100 cycles, and once such a NACK names a frame in A's window, A
must start a replay from that frame within 100 cycles. Both waits are
dropped while a lane of A's transmit map is quiet or sends INIT words,
because A sends no frames while its link is down. Every replay that A starts
is matched to a cause of its own: a NACK of B with a new recovery number,
naming the first frame replayed and sent within 600 cycles before, a switch of
A's transmit map within 600 cycles before, or an ACK timeout (no new ACK
number from B that could have reached A in the 412 cycles before). RETRY at A
must lie between the replays seen at the port and the number of causes,
because a replay that a NACK abandons while its first row is still queued for
the lanes counts although its SOF never reaches the port.

On a design that takes repeated control words both tests fail at the end of
the hold, because the stuck word in slot 3 hides B's ACKs in slot 0 and, for a
NACK, the new recovery number in the other slots of B's NACK rows. An earlier
revision of this design did so: A waited 240 cycles for a new frame after an
ACK of B that left it room, and started no replay on B's second recovery for
139 cycles, until the missing-pair rule dropped the lane 311 and 434 cycles
after the freeze. With repeats taken as lane errors both tests pass, and the
lane is dropped within 20 cycles of the freeze.

The lane-set tests read LINK_STATUS at both ends every 64 cycles and fail when
the transmit map of one end and the receive map of the other differ for more
than 2,000 link cycles. Most of them make A the master first, so that one
end's manual requests win a collision. ``mlane_equal_masters`` leaves both
master bits at zero, the reset value. It reads the tag of each colliding
request from the LSET words at the transmit ports, and the rules of the Lane
sets section then give the outcome it expects from the two tables and tags.

Reinitialization time is measured from the loss of lock at the receiving port
to the first LANE_STATE read that shows the lane ACTIVE again. LANE_STATE is
polled over APB, so the figure includes up to one poll interval (about 10 link
cycles).

The stall of a live change is taken from the longest time between two
delivered beats of a VC at its RX AXI port, in link cycles, while every VC is
backlogged. Each change window opens 500 cycles before the first commit and
closes 4,000 cycles after the last one. The same gap is measured over 4,000
cycles without a change under the settings before and after it, and the stall
is the gap across the change less the longer of those two. The test fails
when a reservation or lane-set change stalls a VC by more than 156 link
cycles.

``mlane_limit_stall`` measures a lane-set switch that changes the frame limit
and is therefore held until the frames taken before it have left. Its window
opens at the COMMIT write and closes 4,000 cycles after both ends show the new
maps, and the stall is the longest gap of VC 0 in that window less the longer
of its gaps over 4,000 cycles before and after the change. The test also
prints, for each end, the cycle of its switching ALIGN pair and the time from
the COMMIT write to the first beat at the far RX port whose first word was sent
after that pair. That time contains the LSET round trip, during which the VC
still delivers on the old lane set, so it is not a stall.
With the seed of the test list, ``top_mlane_limit_stall_l8`` (run by ``make
test``) measures a stall of 31 link cycles for the change from two lanes to one
(a gap of 69 against baselines of 33 and 38) and 2 for the change back.

``mlane_rejoin`` enables only the link-down bit of IRQ_STATUS and watches
``o_irq``, clearing the bit each time it rises, so that a drop of the link-up
state of any length is seen. A LINK_STATUS poll every 64 cycles would miss a
short one. ``mlane_join_switch`` reads and clears the same bit after each step
of a trial. It gives the joining lane 16 words of skew from A to B and none
from B to A, and every other lane the reverse, so the lane trails the set at B
and leads it at A. The offset of a switch is the number of rows between the
end of the regular pair and the start of the switching pair at the transmit
port (0 is a run of four ALIGN rows). Each trial restarts the joining lane so
that it comes up at both ends (seen as the first word each end sends on it
again) half an ALIGN interval before the chosen regular pair reaches the far
end, and it fires the trigger (the COMMIT write or the loss of lock) from the
delays measured in the trial before. The offset and pair that a trial actually
reached are what counts, and a pair that reaches the far end within three
cycles of the lane coming up is not counted. The delay from a COMMIT write to
the switching pair varies between trials, by about 5 rows at LANES=4 and by
more than 20 at LANES=8, and the delay of a takeover also takes a few distinct
values. The test therefore takes the delay seen most often so far, not an
average, and aims each offset again until it is reached, up to 60 times. From
the fourth attempt at an offset it aims one and two rows to either side in
turn, so that an offset is still reached when the common delay is a row or two
off for that position. It prints, for each offset, whether it
was reached and after how many attempts.

A priority change is not held to that target, because the scheduling rules
themselves make a low-priority VC wait after it until every VC of at least its
priority has spent a bucket of up to two frames. A frame-level model of those
rules with the test's settings gives vc 0 a gap of about 270 link cycles
across a change from equal priorities with reservations 64 to priorities 0 to
3 with reservations 48, 64, 48 and 64, against about 100 after it. The test
therefore changes priorities with reservations that fill the link, so that no
bucket sinks far below zero, and it fails when a VC waits longer than the
rules allow: two frames of its own reservation, plus three frames for every
other VC of at least its priority spread over the capacity that their
reservations leave (95% of the payload line rate less their reservations),
plus twice ``FRAME_ROWS + 24`` cycles of delivery.

The payload rate is the bytes delivered at the RX AXI ports over 20,000 link
cycles after 3,000 cycles of warm-up, against ``4 * LANES`` bytes per link
cycle.

The isolation rule is checked at the transmit PHY port by a reference bucket
per channel and end. It gains ``RESERVATION * LANES`` every link cycle and
loses 256 per payload word at each new frame's END, and a channel is isolated
when it falls below ``-256 * THRESHOLD``. At every new frame of an isolated
channel it checks that the bucket held a full frame (``FRAME_WORDS``, or 3
words for broadcast) at the SOF, and that the payload words of new frames
since the isolation are within the reservation over that time plus the
allowance of ``14 * LANES + 32`` words for frames started at the isolation.
The reference sees each frame a few cycles after the transmitter starts it,
so both checks allow the reservation of ``FRAME_ROWS + 24`` cycles more.
Between two new frames the payload count stays the same while the allowed
words grow, so checking at every new frame checks every cycle of the
isolation. The ISOLATION register is polled about every 40 link cycles. Because the
cycle of the isolation is not seen, the count starts at the earliest cycle it
can have, the issue of the poll before the one that shows it. The transmitter
charges a frame before its END reaches the port, so a flag that appears while
the reference bucket is within two frames (plus the reservation of
``FRAME_ROWS + 24`` cycles) of the threshold is taken as the crossing, and one
that appears further above it fails the test.

Corner cases
------------

The corner cases that the requirements name are each covered by a test of the
list.

.. list-table::
   :header-rows: 1

   * - Corner case of the requirements
     - Test
   * - an error burst that hits the NACK itself
     - ``top_nack_hit_l1``, also with the first repeat lost
   * - a lane failing during a lane-set change
     - ``top_mlane_fail_change_l4``
   * - sequence wrap with the retry buffer full
     - ``top_seq_wrap_l1``
   * - a far-end reset mid-frame
     - ``top_loss_far_reset_l1``, ``top_loss_far_reset_l4``
   * - an uncorrectable EDAC error in a receive buffer while the user stalls
     - ``top_loss_rx_stall_l1``, ``top_loss_rx_stall_l4``, and for the
       sidebands of a packet's last row and the next packet's first row
       ``top_loss_rx_sideband_l1``, ``top_loss_rx_sideband_l4``

Other cases are covered as follows.

.. list-table::
   :header-rows: 1

   * - Case
     - Covered by
   * - every length mod 4 and mod ``4 * LANES``, frame-size boundaries
     - ``lengths``
   * - ``tkeep`` zero on a one-byte last beat, random ``tkeep`` elsewhere
     - ``lengths``
   * - a lane error on each word kind, CRC-8 and CRC-16 failures
     - ``single_errors``
   * - bursts of up to four words passing the disconnect threshold
     - ``bursts``
   * - lane disconnect and reinitialization with nothing lost
     - ``reinit``
   * - standby start
     - ``standby``, see the note below
   * - each reset of one domain alone under traffic, at either end, with an
       access in the first cycle after it
     - ``loss_link_reset``, ``loss_user_reset``
   * - correctable and uncorrectable errors in every buffer, and credit after
       many of them
     - ``loss_edac_correct``, ``loss_edac_fail``
   * - a lane reinitialization under traffic at LANES=4
     - ``reinit`` (``top_loss_lane_reinit_l4``)
   * - hot-spare takeover, cold-spare promotion, one-way lanes
     - ``mlane_hot_spare``, ``mlane_cold_spare``, ``mlane_one_way``
   * - every LSET word damaged once, both ends asking at once
     - ``mlane_lset_damage``, ``mlane_manual_both``, and with equal master
       bits ``mlane_equal_masters``
   * - babbling isolation, reservations, time slots
     - ``qos_babble``, ``qos_shares``
   * - broadcast receive FIFO overflow
     - ``qos_bcast`` and ``qos_stats`` force it, and ``clean`` compares losses
       with BCAST_DROP

The specification defines the standby bit only for a lane leaving reset or
OFF, and after a link reset the link side uses the register reset values until
the next commit. ``standby`` therefore commits the bit on a lane that is in
INIT1 with no far end, and it reports whether the lane enters STANDBY. It
fails only when the commit is not done, when a lane in STANDBY is not quiet, or
when the link does not come up.

Seed sweeps
-----------

The tests of the list run one seed each. To find what those seeds miss, the
top-level tests were also run over ranges of further seeds, at the parameter
sets of the list. Each run used the ``sim`` binary that
``scripts/run_tests.py`` builds for that parameter set, started as
``sim +TEST=<test> +SEED=<n>`` with the plusargs shown, and was judged as the
script judges a test: a ``TEST PASSED`` line and exit code 0, within 1,500 s
of wall-clock time. All 1,175 runs passed, so no seed was added to the list.

.. list-table::
   :header-rows: 1

   * - Tests
     - LANES of the build
     - Seeds per build
   * - ``bursts``, ``single_errors``, ``nack_hit``, ``seq_wrap``,
       ``credit_stall``, ``lengths``, ``recovery_time``, ``reinit``,
       ``standby``, ``qos_reconfig``, ``qos_babble``
     - 1
     - 40 (1001 to 1040)
   * - ``clean``, ``apb_smoke``
     - 1
     - 20 (1001 to 1020)
   * - ``credit_stall``, ``lengths``, ``reinit``, ``qos_reconfig``,
       ``qos_babble``, ``qos_bcast``
     - 4
     - 35 (1001 to 1035)
   * - ``bursts`` with ``+ROUNDS=3``, ``qos_live``, ``clean``,
       ``qos_stats``, ``qos_shares`` (also with ``+MIXED``),
       ``qos_throughput`` with ``+BOTH_WAYS``
     - 4
     - 20 (1001 to 1020)
   * - ``recovery_time``
     - 4
     - 10 (1001 to 1010)
   * - ``mlane_stripe``, ``qos_reconfig``
     - 3, 5 and 7
     - 20 (1001 to 1020)
   * - ``mlane_stripe``, ``qos_reconfig``, and ``qos_babble`` at LANES 8
     - 2, 6 and 8
     - 10 (1001 to 1010)
   * - ``clean``
     - 3, 5 and 7
     - 10 (2001 to 2010)
   * - ``bursts`` with ``+ROUNDS=16``, ``nack_hit`` with ``+CASES=30``
     - 1
     - 10 (2001 to 2010)
   * - ``seq_wrap`` with ``+WRAPS=40``, and ``bursts`` with ``+ROUNDS=12``
       at LANES 4
     - 1 and 4
     - 5 (2001 to 2005)
   * - ``qos_reconfig`` with ``+STEPS=150``
     - 1, 3, 4, 5 and 7
     - 5 (2001 to 2005)
   * - ``clean`` with ``+READY=10 +GAP=0``, and with ``+LENGTH_MIN=1
       +LENGTH_MAX=8 +PACKETS=600``
     - 2, 3, 4, 5, 7 and 8
     - 5 (3001 to 3005)

The builds at LANES 2 to 8 are those of ``top_qos_reconfig_l2_v1`` to
``top_qos_reconfig_l8_v8``, with their VCS and buffer depths. The loss tests
and the multi-lane tests other than ``mlane_stripe`` were not part of this
sweep, and neither was ``mlane_throughput``. A sweep applies only the checks
of the test it runs, so it adds cases to those checks and does not add
checks.

Limits of the testbench
-----------------------
* The reset tests keep ranges where the specification leaves the outcome
  open: ACKs taken in the last 24 cycles before a reset, frames accepted by
  the resetting end in its last cycles, and frames accepted between the end
  of a user-domain reset and the opening of its ports. The arrival of a row
  at the far port is computed from the channel latency and skew, not
  observed, and may be taken up to two cycles late. At the far end of a
  reset the 24 cycles count back from the first loss of lock, after which no
  row is decoded. The link-reset tests destroy the ACKs of the resetting
  end's last 64 cycles, so that the far end's DROP_TX_RESET is one value, and
  only ``top_loss_link_window_a_l4`` keeps ACKs in the undecided cycles.
* A two-state simulation cannot show a flop that samples a changing value
  across the crossing. The held drop counts that the link side of each VC
  buffer takes from the user side are checked instead by assertions that
  they stay stable in the link cycles around the one that takes them
  (``a_ends_held_stable``, ``a_ends_unwritten_stable``,
  ``a_ends_taken_stable``) and that the user side never reloads them while
  they are on offer (``a_offer_idle``). The unit tests ``vc_tx_link_user_*``
  and ``vc_rx_link_user_*`` sweep a user-domain reset over the link side's
  settle start after a link-domain reset.
* ``vc_rx_reopen_*`` reset the link domain 1 to 8 link cycles after the link
  side of the receive buffer opens, so that the user side offers the packet
  ends taken while its ports were open and still sees the last offer as
  taken. They check the drop counts of each round, and fail if no round
  offers taken packet ends that way. They cannot show that the user side
  must wait for the taken flag to fall before it raises the offer. The offer
  follows the fall of the acknowledge, which comes two link cycles or more
  after its rise, so in a two-state simulation the link side sees the last
  offer withdrawn at one link edge or more with or without that wait.
* The reset tests find the A of the far transmitter at a reset by applying
  the ACK and NACK rows sent before it with the window rules of the monitor.
* The monitor takes the ACK and NACK words that the far end sent, minus those
  that a test reports destroyed. A word lost on a stuck lane after it froze,
  or a NACK destroyed in ``nack_hit``, is still applied, so the monitor's A can
  run ahead of the transmitter's until the next word, and an overrun of the
  window in that time is not seen. Rows are taken at the earliest arrival,
  40 cycles after they were sent, which has the same effect for the few
  cycles of skew, deskew and the receive path.
* After a link-domain reset the AXI ports are checked closed only from the
  fourth user clock edge, and the sinks accept withdrawn beats from the reset
  until 140 link cycles after the ports open. The specification gives no
  latency for either.
* The width of the sideband code is not specified, so the testbench checks
  only that a codeword starts right above the word codes, and damages the
  sideband through its check bits 1 and 2.
* A row damaged as soon as it is written is found by copying the RAM model
  once per link cycle, so a design that reads a row less than one link cycle
  after writing it would read it undamaged.

* Credit and ACK arrival are modelled at the earliest possible cycle, so a
  transmitter that runs ahead of a limit it has not yet received is not
  caught.
* A frame cut by a quiet lane is charged to its VC when a copy whose CRC-16
  matches the words seen is sent, which is usually its replay, because the
  END that follows the cut can belong to a later frame. Until then the
  credit check at each new frame allows the rows of the cut frame.
* The lane-error reference gives a lane the deskew error of a pair with no
  ALIGN slot when no slot arrives within P + 3 words of the last slot of the
  run before, and it does not check that another lane of the receive set
  brought its pair. It does not model the deskew error of a lane more than 18
  words away from the others, which no test provokes.
* CRC8_ERR is not compared after code violations, because the specification
  does not say whether a word that is already a lane error is also checked
  for its CRC-8.
* A stuck lane is modelled as a receive port frozen on one word, and the
  lane-set tests freeze it on a data word. A port frozen on an ALIGN word is
  not tested, because the specification does not say whether an ALIGN run
  longer than a pair is a lane error.
* After a change of the transmit map the link monitor accepts an EOF frame
  that carries the limit in force when its SOF was sent or when it ends. It
  also accepts the limit from before the change, for a replayed frame at any
  time and for a new frame until a new frame has ended with EOF at the new
  limit, because frames leave in the order the transmitter took them and a
  frame taken before the switch can leave after it while the link is down.
  It checks credit against the smaller of the two limits. It does not check
  that a switch made with the link up holds new frames until the switching
  ALIGN pair is out.
* ``mlane_throughput`` at LANES 8 gives 69.6% of the line rate, held by
  credit rather than by the retry window. The test list gives the reason.
* The link-down watch of ``mlane_rejoin`` sees IRQ_STATUS bit 4, so two
  drops of the link closer together than one APB write count as one. A test
  that only needs to know whether the link dropped is not affected.
* The channel model regains lock as soon as the far end's transmitter starts
  again, so ``mlane_rejoin`` holds a lane that lost lock down by freezing its
  receive port one cycle after the loss, until the test releases it.
* ``mlane_join_switch`` takes the first word that an end sends on the joining
  lane again as the cycle in which the lane comes up at that end. The lane
  state inside the receiver is not seen, so a pair that reaches the far end
  within three cycles of that is not counted as reached. A manual switch
  aims with the delay seen most often and retries each offset until it is
  reached, and the test fails if an offset from 1 to 20 rows is never hit.
* The stall of a switch held for a frame-limit change is measured at LANES 8,
  from two active lanes to one and back. Other limit changes are covered by
  the lane-set unit tests and by the frame-limit rule of the link monitor, not
  by a stall measurement.
* ``mlane_one_way`` is written for LANES 3 and up. At LANES 2 its last commit
  is refused, as Commits step 6 requires, because both lanes are one-way.
* The wait allowed after a priority change in ``qos_live`` is a bound from
  the scheduling rules, not a prediction. At LANES 4 it allows vc 0 1,213
  link cycles, so it catches a VC that starves but not one that waits a few
  hundred cycles longer than an exact scheduler would.
* ``qos_stats`` does not drive EDAC_CORRECT, EDAC_FAIL, DROP_CONTINUATION,
  DROP_TX_RESET or DROP_RX_RESET, and it checks them only as zero. The loss
  tests drive them (see Statistics).
* A packet whose last row left the transmit buffer a few cycles before a
  reset of the own link domain may go uncounted, and the test can't see it at
  the port, so it accepts an own DROP_TX_RESET one below the packets not sent
  to their end word. Two such packets in one reset would not be told from a
  missed count.
* DROP_RX_RESET at an end whose user domain is reset is printed and not
  compared, because the specification names no counter for the packets that
  the reset empties from the receive buffer.
* RETRY is predicted by the replay model in the directed retry tests, by
  ``takeover_retry``, ``sof_hidden``, ``replay_acked`` and ``replay_held``,
  and kept as a range in the random and timing tests.
  The model takes a recovery to last at least the NACK round trip and gives a
  range for a fault up to 1,000 cycles after that, and for one that reaches
  two frames. The loss tests do not compare RETRY in the reset window.
* The specification does not say from which cycle ``RECOVERY_TIMEOUT`` is
  counted. ``sof_hidden`` takes its bound from the first damaged word, which
  holds for a count from the start of the recovery, and prints how far B's
  NACK with the next recovery number follows the first.
* A burst on a lane whose receive port is rotated damages the end of the word
  sent before its target as well, so ``single_errors`` and ``recovery_time``
  damage two words there where they name one.
* ``recovery_bursts`` keeps VC 0 backlogged, so the ALIGN pairs it hits lie
  inside a frame or next to a SOF or END, and it does not aim at pairs on an
  idle link, where nothing would be resent. It damages the direction from A
  to B only, and its slips fall on an ALIGN word that the burst leaves whole,
  because the elastic buffer can't recognize a damaged one. Its skews are the
  two ends of the range, and each LANES 1 row sees one byte rotation.
* The design's assertions are off until every domain has left its first
  reset, or has been held in it for 16 cycles of its clock, so the state
  before the end of the first reset is not checked by them. Where a test
  holds one end in reset, they come on at the 16th cycle of each clock, a few
  cycles after the other end has left reset.

Retry unit test
---------------

The retry unit test (``tb_retry``, the ``retry_*`` tests) joins the
transmitter (``ldg_link_tx``) and the retry buffer to the receiver
(``ldg_link_rx``) over row channels of 40 to 60 cycles in each direction. The
testbench models the transmit buffer, the scheduler and the receive buffer,
and checks every packet at its receive port against its own scoreboard. At
the group port it checks each control word against its request and the
CRC-8, CRC-16 and format of each frame, and it compares a replayed frame with
the original. The cases below run in this order in every ``retry_*`` test
that does not name a case of its own with a plusarg.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Checks
   * - clean traffic
     - random packets on every VC, broadcast messages
     - delivery, no replay
   * - forward faults
     - one at a time: a damaged payload row, a silent payload error, a SOF
       with a bad CRC-8, a damaged END row, a lost SOF row, a lost END row
     - a replay for each, CRC16_ERR and CRC8_ERR counted, recovery shorter
       than ``ACK_TIMEOUT``
   * - reverse faults
     - lost ACKs, lost FCTs, a lost NACK
     - delivery, the repeated NACK acted on
   * - recovery numbers
     - a recovery, a damaged word between frames, a second recovery
     - no NACK or replay between frames, the second recovery numbered next
   * - ``RECOVERY_TIMEOUT``
     - the replay after a damaged row lost as well
     - a new recovery
   * - ACK timeout, window full
     - every ACK lost until the window holds 16 frames
     - a replay
   * - ACK timeout cycle
     - on an idle link with every ACK held: one frame sent from an empty
       window, then two frames and one ACK that moves A past the first
     - the RETRY pulse of each timeout in the cycle that the rule gives
       (below), A unmoved by the timeout, no other replay
   * - uncorrectable rows
     - a transmit buffer row of a queued packet on each VC, then the first
       row of a complete frame in the retry buffer before its replay
     - the frame ends with EEP at its original length, the packet ends in
       error, its later frames are dropped
   * - uncorrectable row of a cut frame
     - a NACK names the first frame of a three-frame packet while that frame
       is read, 4 rows in (2 where the frame limit is below 12 rows), and a
       row of it already in the retry buffer (row 0, then the row read just
       before the NACK) is broken before the replay reads it
     - the original frame never ended, the replay reads fewer retry buffer
       rows than the frame has and goes on from the transmit buffer, the
       frame ends with EEP and a good CRC-16 at its full length, one
       uncorrectable read, no NACK or CRC16_ERR at the far end, the packet
       ends in error with DROP_CONTINUATION 2, the next packet arrives whole
       and DROP_RX_RESET stays, then packet ends retired at their ACKs in
       the first trial and DROP_TX_RESET 2 at a link reset with nothing
       acknowledged in the second
   * - transmit buffer frame dropped at its first row
     - on one VC with nothing else queued, a long packet whose row at the end
       of its first frame is uncorrectable, then a two-row packet whose last
       row is uncorrectable with short packets behind it, so that the next
       frame is taken before the failure comes back
     - exactly one first-row read cancelled by the buffer and one frame
       dropped at its first row by the return stage in each trial, the frame
       ends with EEP at its full length and the first bit, the next packets
       arrive whole, one uncorrectable read, DROP_CONTINUATION and
       DROP_RX_RESET stay, no NACK, CRC error or replay, the rows kept from
       the reservations equal the rows sent plus one per first frame, every
       frame taken is reported as ended with the words it sent, and the credit
       is back at ``RX_REGION_ROWS - 1`` once every row is freed. The case is
       skipped, with a message, where the credit covers a single reservation
       (``retry_l2_region2``), because no frame can then follow at once.
   * - replay hold and switch
     - a damaged row while replays are held, then an automatic switch
     - delivery
   * - NACK on the frame being read
     - a NACK naming the frame still read from the transmit buffer
     - a replay, delivery
   * - user stall
     - no row read at the receive port until credit runs out
     - no row written past the region
   * - random faults
     - 20 faults of the kinds above, which may overlap
     - delivery
   * - lost packets
     - link resets with packets partly sent, partly acknowledged, in mid-frame
       and just after a packet end was read
     - DROP_TX_RESET from the packets whose end frames were not acknowledged
   * - link reset and drain
     - a link reset in mid-traffic, then the link drained
     - traffic after the reset, every packet end retired once
   * - NACKs outside the window
     - six frames with their ACKs held, then NACKs outside the window
     - A, N and E kept, no replay
   * - receive packet state
     - injected frames: a first frame into an open packet, a link reset with
       a packet open, a VC emptied around first, end and error end frames,
       a second error end row before a row is read
     - error end beats, DROP_RX_RESET, DROP_CONTINUATION, rows freed
   * - first frame dropped into an open packet
     - on every VC in turn, after a link reset: a first frame ending EOF,
       then a first frame numbered E into its open packet, dropped after some
       of its rows were written, once by a bad CRC-16 and once by a damaged
       third row, then the same frame again, good
     - before the frame comes again, the open packet's rows committed with an
       error end row after them and the dropped rows rewound, then the open
       packet ended in error at its full length and the new packet whole,
       DROP_RX_RESET exactly 1, CRC16_ERR 1 for the bad CRC-16 and 0 for the
       damaged row, a NACK with E and the next recovery number, exactly one
       recovery, which has ended, DROP_CONTINUATION unchanged, and the rows
       of both packets, the error end row and the new packet's end row freed

``retry_stalled_port_*`` run the case of first frames into the open packets
of a stalled receive port alone (``+stalled_port``), ``retry_cut_replay_*``
the NACK that names the frame being read at rows 1 to 4 (``+cut_replay``),
and ``retry_nack_outside_*`` the NACKs outside the window
(``+ignored_nacks``).

The specification gives neither the delay from the cause of a replay to its
first row nor the cycle in which the ACK timeout count starts, so the ACK
timeout case takes one reading of the rule and holds the replay to it
exactly. The count is zero in the first cycle in which the window holds its
new N (a frame sent from an empty window) or its new A (an ACK), and the
timeout acts in the cycle in which the count reaches ``ACK_TIMEOUT``. The
delay to the RETRY pulse is measured on the replay of an automatic switch,
which replays from A without cutting a frame as the timeout does, and which
acts in the cycle of its pulse. A timeout that replays one cycle late or
early in either window fails the case. The retry-window proof allows a range
of two cycles instead (see Formal proofs).

Formal proofs
-------------

``make formal`` runs one SymbiYosys proof for each file in ``dv/formal``, in
parallel, and fails unless every task of every proof passes. Each harness
instantiates the unit as it is in ``rtl/``, starts it in reset, states what the
surrounding logic guarantees as assumptions, and checks its properties as
one-expression immediate assertions, which is the form Yosys reads.

.. list-table::
   :header-rows: 1
   :widths: 18 42 22 18

   * - proof
     - properties
     - assumptions
     - method
   * - ``ldg_vc_rr_arbiter``, 5 requesters
     - a grant goes only to a requester, every cycle with a request has a
       grant, and a requester that keeps asking is passed over at most 4
       times
     - none
     - unbounded (``abc pdr``)
   * - ``ldg_link_tx_window``
     - at most 16 frames are outstanding, the oldest frame moves forward only
       and never past the newest, and only a NACK with a new recovery number
       cuts a frame. An ACK outside the window leaves A and N unless a NACK
       of its row cuts. A NACK that is ignored, because it lies outside the
       window that the ACK of its row leaves or carries the last recovery
       number, leaves A where that ACK put it, leaves N, and cuts nothing. A
       replay at a frame boundary needs the ACK timeout or an automatic
       switch, and a window without progress is replayed at most
       ACK_TIMEOUT + 1 cycles after its last change
     - a frame numbered only into a free slot, ACK_TIMEOUT fixed at 0 to 15.
       ACK and NACK carry any number and recovery number in any cycle
     - unbounded (k-induction, depth 20)
   * - ``ldg_link_tx_credit``, 2 VCs
     - credit never goes negative or past the receive region, and a VC whose
       credit flag is set has room for a frame of the frame limit and the row
       of its packet's error end
     - a VC taken only with its flag set and at most three of its frames
       open, a fourth taken only in the cycle that refunds its oldest,
       refunds from nothing up to the whole reservation of the oldest open
       frame, limits that only move forward and stay within the region of the
       rows sent, a fixed charge of two rows or more
     - unbounded (k-induction, depth 4)
   * - ``ldg_async_fifo``, 4 entries, unrelated clocks
     - with no reset after power-up, entries leave in order with none lost
       or doubled and never more than 4 held; with resets of either side at
       any time, entries leave in order and none twice; neither port
       accepts a transfer while its side is in reset
     - both sides in reset together at power-up
     - bounded, 24 steps of the solver's global clock
   * - ``ldg_link_rx_seq``, 4 lanes, with ``ldg_link_rx_request``
     - a frame is handed on only at its own END, at most once after its
       SOF, and only when it carries the number after the last frame handed
       on since the link reset. A frame is taken for storing only with that
       number, and its rows, drops and cuts fall inside it. ACK and NACK
       carry the count of frames handed on, so they never cover a frame that
       was not handed on
     - none on the rows, which carry any sequence number, SOF check, CRC-16
       result, damage, length and END kind, with link resets in any cycle.
       ACK and NACK are taken only while requested
     - unbounded (``abc pdr``)
   * - ``ldg_sched_babble``, LANES 1 with 3 VCs and LANES 4 with 4 VCs
     - an isolated channel never starts a frame that takes it past its
       reservation, an eligible VC that is not isolated is passed over by
       at most VCS - 1 frames of VCs with its own key and never by a VC with
       a worse key, and a pick is made whenever a channel that is not
       isolated is eligible
     - a pick taken only while valid, a frame ended only after it started,
       fewer than 7 frames of a channel open, at most ``FRAME_WORDS`` words
       in a frame (3 in a broadcast frame), settings and isolation clears
       that may change in any cycle
     - unbounded (k-induction, depth 3)

The receiver proof drives the sequence unit with any stream of checked rows.
A frame is handed on when the unit accepts it at its END (``o_accept``).
The store unit then commits or frees its rows, or the unit sends a broadcast
frame's message on. The harness keeps its own count of the frames handed on since the
last reset and the number of the last SOF, and checks the unit's events and
the ACK and NACK numbers of the request unit against them. Rows that arrive
while the store unit ends the open packets of a link reset do not reach the
unit, as in the receiver. Sequence numbers are 6 bits, so a frame sent 64
numbers before the expected one carries the expected number and is accepted.
The 16-frame retry window keeps such a frame off the link, and the proof does
not cover it. The unit's own assertions of these properties (see Assertions
in simulation) are one-expression concurrent assertions, so the proof reads
and proves them too.
Run alone by ``scripts/formal.sh``, which ``make formal`` calls for each
proof, it took 4 s on the loaded machine.

The retry-window proof runs k-induction in ``smtbmc`` with yices. ACK and
NACK numbers are not assumed to lie in the window, so the old ACKs of a stuck
lane and the NACK that shares a row with a later ACK are covered. The harness
judges each ACK and NACK against the window that the unit showed in the cycle
before, the ACK first, and keeps its own copy of the last recovery number to
tell a fresh NACK from a stale one. Induction has to know that this copy equals
the unit's register, so the harness asserts that equality as well. It is
proved with the other properties and assumed nowhere. The proof also reads the
unit's own concurrent assertions (``a_window_size``, ``a_forward``,
``a_fresh_nack``, ``a_ack_window``, ``a_nack_window``, ``a_nack_stale``,
``a_next_numbered``, ``a_timeout`` and ``a_soft_cause``), which state the
same rules in the one-expression form, and proves them too. The unit counts
the waiting cycles for its two timeout assertions in its assertion section, as
the harness does. A new ``ACK_TIMEOUT`` applies from the cycle it arrives, so
these two assertions do not judge a wait in which the setting changed, until
the window next moves, empties or is replayed. The proof holds
``ACK_TIMEOUT`` fixed, and there the unit's rule and the harness's are the
same. Induction closes at depth 17, because a window without progress can run
ACK_TIMEOUT + 1 cycles, up to 16, before the timeout property is decided. The proof uses depth 20 to leave a margin. Run alone by
``scripts/formal.sh``, which ``make formal`` calls for each proof, it took 6 s
to 12 s at load averages of 40 to 48 on 8 cores.

The scheduler proof states its two properties as the specification's rules
(see Babbling isolation and Frame scheduler in the interface specification):

* Reservation. From the cycle in which a channel's isolation is counted, the
  harness keeps a margin: ``RESERVATION * LANES`` for every cycle after that
  one, less ``256 * FRAME_WORDS`` (768 for broadcast) for every frame the
  channel starts, with the words the frame did not carry returned when it
  ends. Frames open at the isolation end first and are left out. While the
  channel stays isolated the margin never falls below zero. A frame counts in
  full while it is open, so this is stronger than the rule ``256 * W <= G``,
  which counts the words of the started frames.
* Waiting bound. A pick is formed in the cycle before it can be taken. A pass
  is the take of another VC whose pick was formed while the watched VC was
  ready, had credit and an open slot, and was not isolated then or in the
  cycle after. Passes are counted in a row until the watched VC is taken, is
  not eligible when a pick is formed, or a VC that was ready, had credit and
  an open slot had a better key (positive bucket first, then ``PRIORITY``).
  At most VCS - 1 passes are counted, and no pass goes to a VC with a worse
  key. A broadcast frame is not a pass, because broadcast always goes first.

Assertions in simulation
~~~~~~~~~~~~~~~~~~~~~~~~

Every property that a proof checks is also a concurrent assertion in the
unit's RTL, except the credit's bound at the receive region, which the
top-level testbench checks. Each runs with
assertions on in the unit's own tests (``async_fifo_*`` and ``bcast_*`` for
the FIFO, ``vc_tx_*`` and ``vc_rx_*`` for the arbiter, ``retry_*`` for the
retry window, credit and sequence units, ``sched_*`` for the scheduler) and in
every top-level test. A count that an
assertion needs is kept beside it in the assertion section, outside synthesis.
The harnesses also assert invariants that tie their own counts to the unit's
registers so that induction closes (``a_recovery_copy``, ``a_open``,
``a_charged``, ``a_limit``, and in the scheduler proof ``a_open_count``,
``a_cover_stay``, ``a_cover_start``, ``a_positive``, ``a_late_reset``,
``a_early_open``, ``a_margin_positive``, ``a_margin_unearned``,
``a_event_bucket``, ``a_watched_range``, ``a_pointer_range`` and
``a_pass_distance``). These are statements about the harness, not about the
unit, and have no assertion in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - proof
     - harness property
     - assertion in the RTL
   * - ``ldg_vc_rr_arbiter``
     - ``a_grant_requested``, ``a_grant_when_requested``, ``a_index_range``,
       ``a_wait_bound``
     - the same names in ``ldg_vc_rr_arbiter``. ``a_wait_bound`` keeps a count
       for every requester, where the harness watches one
   * - ``ldg_link_tx_window``
     - ``a_window``, ``a_forward``, ``a_fresh_nack``
     - ``a_window_size``, ``a_forward`` and ``a_fresh_nack`` in
       ``ldg_link_tx_window``
   * -
     - ``a_ack_outside``, ``a_nack_outside``, ``a_nack_stale``
     - ``a_ack_window``, ``a_nack_window`` and ``a_nack_stale`` check A and
       the replay, and ``a_next_numbered`` checks that only numbering moves N
   * -
     - ``a_timeout``, ``a_soft_cause``
     - the same names, with the rule for a changed ``ACK_TIMEOUT`` given above
   * - ``ldg_link_tx_credit``
     - ``a_in_region``
     - ``a_in_region`` in ``ldg_tb_credit_check``, which ``ldg_tb_top``
       places beside each end's credit unit, so it runs in every top-level
       test and not in the unit tests. It reads the unit's limit, charges,
       reservations and refunds by hierarchical reference, queues each VC's
       reservations until their refunds to find the rows of its open frames,
       and takes the region size from the far end's ``RX_FRAMES`` and
       ``LANES``. ``a_refund_open`` and ``a_open_frames`` check that every
       refund closes an open frame, returns no more than it reserved and
       finds room in the queue of three. ``a_credit_positive`` in
       ``ldg_link_tx_credit`` also asserts the lower bound
   * -
     - ``a_room``
     - ``a_room``, against the frame charge of the cycle before, which is the
       one the credit flag was formed with
   * - ``ldg_async_fifo``
     - ``a_in_order``, ``a_newer``
     - ``a_rd_data``, ``a_rd_newer`` and ``a_rd_next`` in ``ldg_async_fifo``.
       Each entry carries a tag, the count of writes before it, which is never
       reset. An entry read carries the data written with it, is newer than
       the last one read, and is the next one unless the read side has
       re-based since
   * -
     - ``a_depth``, ``a_written``
     - ``a_rd_held``: an entry read has been written, and no more than
       ``2 ** DEPTH_LOG2`` entries, itself included, have been written since
   * -
     - ``a_write_closed``, ``a_read_closed``
     - ``a_wr_reset_closed`` and ``a_rd_reset_closed``
   * - ``ldg_link_rx_seq``
     - ``a_next_in_sequence``, ``a_whole_frame``
     - ``a_next_in_sequence`` and ``a_handed_once`` in ``ldg_link_rx_seq``
   * -
     - ``a_ack_covered``, ``a_nack_covered``
     - ``a_acknowledged_handed``, on E, which ``ldg_link_rx_request`` sends
       as the number of both
   * -
     - ``a_start_in_sequence``, ``a_rows_in_frame``, ``a_cut_in_frame``,
       ``a_new_recovery_cause``, ``a_damaged_sof``
     - the same names
   * - ``ldg_sched_babble``
     - ``a_reservation_kept``, ``a_wait_bound``
     - the same names in ``ldg_sched``
   * -
     - ``a_pass_key``, ``a_pass_order``
     - ``a_pick_best`` and ``a_pick_order``, on every eligible VC when the pick
       is formed
   * -
     - ``a_pick_when_eligible``, ``a_event_isolated``
     - ``a_pick_when_free`` and ``a_babble_flag``

The FIFO's unit test also checks order against its own scoreboard, with random
clock ratios and resets.

Netlist test
------------

``make gls`` runs the netlist of the ``LANES=1``, ``VCS=1`` build in Icarus
Verilog with the PDK's standard-cell models (read with ``-gno-specify``) and the
project's SRAM models. By default it takes the netlist that ``make synth
SYNTH_PARAMS=LANES=1,VCS=1`` writes. Set ``GLS_NETLIST=<file>`` to run another
netlist of that build, such as the routed one. The target is part of ``make
pnr`` and is not run in CI.

Neither the netlist nor the cell and SRAM models has an initial value, so every
flop and RAM word starts unknown. The testbench in ``dv/gls`` is plain
SystemVerilog without classes.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``ldg_gls_tb.sv``
     - clocks and resets, both ends, the lane channels, the test sequence and
       the watchdog
   * - ``ldg_gls_end.sv``
     - one ``ldg_top`` with its APB host, packet sources, checking sinks and the
       checks of its control outputs
   * - ``ldg_gls_line.sv``
     - one direction of one lane, a delay line of 40 link words

Two netlist instances are joined back to back. Both link clocks run at 78.125
MHz with end B 3.1 ns behind end A, because the delay line has no elastic
buffer to absorb a frequency offset. The user clocks run at 96.0 MHz (A) and
96.3 MHz (B). While a sender is quiet or powered down, or its quiet and
power-down outputs are unknown, the receiving end sees loss of lock with random
data, K and code-violation flags. The testbench drives and samples every port
at falling edges, so that it never races the netlist's flops.

The test runs these steps:

1. All four resets are asserted from time zero. They are released after 16
   (A link), 24 (B link), 20 (A user) and 12 (B user) cycles of their own
   clocks.
2. Each end reads ID and BUILD, writes LINK_CFG (the master bit at end A) and
   IRQ_ENABLE (commit done and link up), and writes COMMIT. It then polls
   LINK_STATUS until the link is up and COMMIT_STATUS until the commit is done.
   ``o_irq`` must be high and IRQ_STATUS must read 0x09, and after IRQ_STATUS is
   cleared ``o_irq`` must be low. LINK_STATUS and LANE_STATE must show lane 0
   active.
3. Each end sends 24 packets of 1 to 160 bytes on every VC. A source leaves
   20% of its cycles idle, and the far sink is ready in 60% of the cycles. Length
   and payload of a packet are a hash of the seed, the sending end, the VC and
   the packet number, so the sink recomputes them. Every byte, ``tkeep`` and
   ``tlast`` are compared, ``tuser`` must be low on the last beat, and a packet
   that is missing, doubled or out of order fails the comparison.
4. After 500 more link cycles every statistics counter must read zero at both
   ends.

Every APB access must complete within 200 cycles with ``pslverr`` low, and a
read must return a known value. The test fails at 40,000 link cycles. It
prints its progress and a table of the control outputs, and ends with ``TEST
PASSED`` or with ``TEST FAILED:`` and a nonzero exit code. A run of ``make
gls`` takes two to three minutes, nearly all of it in ``vvp``.

Control outputs are checked at every falling edge of their own clock from the
fourth edge of their domain's reset, the shortest reset that the specification
allows. Any unknown bit on them fails the test.

.. list-table::
   :header-rows: 1

   * - Outputs
     - Check
   * - ``o_phy_tx_k``, ``o_phy_tx_quiet``, ``o_phy_pd``
     - known
   * - ``o_tx_tready``, ``o_rx_tvalid``, ``o_bc_tx_ready``, ``o_bc_rx_valid``
     - known, and low from the first edge of the user reset until it ends
   * - ``o_rx_tlast``, ``o_rx_tkeep``, ``o_rx_tuser``
     - known, and while ``o_rx_tvalid`` is low ``tlast`` and ``tuser`` low and
       ``tkeep`` all ones
   * - ``o_apb_pready``, ``o_apb_pslverr``, ``o_irq``
     - known
   * - ``o_phy_tx_data``
     - known while its lane is neither quiet nor powered down
   * - ``o_rx_tdata``
     - compared on the bytes that ``tkeep`` marks in every beat taken
   * - ``o_bc_rx_channel``, ``o_bc_rx_data``
     - not checked, because no broadcast message is sent and
       ``o_bc_rx_valid`` must stay low
   * - ``o_apb_prdata``
     - known when a read completes

The data buses are held to a weaker rule because flops and RAM words that hold
only data are not reset, and their value is ignored until the qualifying valid
or ready is set. ``tlast``, ``tkeep`` and ``tuser`` are held to the rule of
control outputs, so that user logic that decodes them ahead of ``tvalid`` never
sees an unknown, and the specification gives their values while ``tvalid`` is
low.

Without the define ``LDG_GLS_NETLIST``, the files of ``dv/gls/ldg_gls.f``
build against the RTL (``rtl/ldg.f`` and ``rtl/sram_models.f``) with the
build's parameters, and Verilator runs them with ``--timing``. Icarus 13
cannot read the RTL. It does not support the ``inside`` operator, and it fails
to evaluate the constant functions that fill arrays, such as the frame-limit
table of ``ldg_lane_set`` and the CRC-16 maps of ``ldg_pkg``. As Verilator has
two states, the RTL run checks the traffic, the registers and
the counters but not the unknowns.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``make gls`` on the synthesized netlist of ``make synth
       SYNTH_PARAMS=LANES=1,VCS=1`` of this revision (51,071 cells)
     - PASS, 1,868 link cycles. All 48 packets arrive intact and in order,
       the registers and counters read as expected, and every control output
       is known from the fourth edge of its reset.
   * - ``make gls`` on the netlist after clock-tree synthesis, written by
       OpenROAD from the layout database (``4_cts.odb``) of the RTL before
       this revision's reset drop counts and lane-set changes
     - PASS, 1,868 link cycles
   * - the same testbench on the RTL in Verilator
     - PASS, 1,868 link cycles
   * - ``make gls`` on the routed netlist
     - not run, as the layout has not finished

The cell models have no delays, so a clock tree only changes the order of
events within one time step. The netlist with its clock tree ran cycle for
cycle like the RTL.

Coverage
--------

``make test`` builds every unit and top-level test with Verilator's line and
user coverage and keeps one data file per passing test. ``make coverage``
merges them and counts each line and branch point of the RTL once for its
module: a point is covered when any instance in any build reached it. The
behavioural models of the SRAM macros are left out, because synthesis replaces
them with the macros. The target fails when the lines or the branches of the
design fall below 90%, when there is no data, or when a design file with
procedural code has no data at all.

Cover points
~~~~~~~~~~~~

The corner cases and the other cases of the test plan (the two tables under
Corner cases) are written as covergroups in ``ldg_tb_cover.sv``, which
``ldg_tb_top`` instantiates once. It samples the ports of both devices, the
words on the transmitting PHY ports, the faults that the channel model reports
and the bit flips that the loss tests put into the buffer RAMs. It reads no
signal inside the design. ``make coverage`` reads every bin of these
covergroups from the merged data, prints each with its hits, and fails when a
bin was never hit and is not listed in ``scripts/coverage.py`` with the reason
it is not covered. It also fails when the data holds no bins at all.

Verilator writes each bin as ``covergroup.coverpoint.bin`` (a cross bin as
``covergroup.cross.bin1_x_bin2``), summed over the builds. ``get_coverage()``
returns 0 in Verilator, so the figures come only from the data file. Bins of
``cg_length`` that depend on ``LANES`` exist only in the builds that have
them.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Case of the test plan
     - Bins
     - Hit in the measured run by
   * - an error burst that hits the NACK itself
     - ``cg_line_fault.cp_fault.nack_burst``, a burst of 2 to 4 words that
       starts on a NACK
     - ``nack_hit``
   * - a lane failing during a lane-set change
     - ``cg_case.cp_case.lane_fail_in_change``: loss of lock or a stuck port
       on a lane of the sending map while an LSET request is unanswered or
       within 256 cycles of its answer
     - ``mlane_fail_in_change``
   * - sequence wrap with the retry buffer full
     - ``cg_case.cp_case.seq_wrap_window_full``: a new frame with 16 frames
       unacknowledged whose window spans sequence number 0
     - ``seq_wrap``, ``credit_stall``, ``qos_reconfig``
   * - a far-end reset mid-frame
     - ``cg_case.cp_case.far_reset_mid_frame``: a link reset of one end while
       both ends are inside a frame on the line
     - ``loss_far_reset``, ``loss_link_reset``
   * - an uncorrectable EDAC error in a receive buffer while the user stalls
     - ``cg_case.cp_case.rx_fail_user_stalled`` (a double flip in an RX row
       while a VC of that end has ``tvalid`` high and ``tready`` low), and
       ``cg_buffer_fault.x_buffer_severity.rx_x_uncorrectable``
     - ``loss_edac_fail``, ``loss_rx_stall`` (the stalled bin only with
       ``+SIDEBAND``)
   * - every length mod 4 and mod ``4 * LANES``, frame-size boundaries
     - ``cg_length``: accepted packet lengths mod 4 and mod ``4 * LANES``,
       and lengths within one word below, exactly at or within one word above
       a multiple of the frame size
     - ``lengths``, ``clean`` and most other traffic
   * - ``tkeep`` zero on a one-byte last beat, random ``tkeep`` elsewhere
     - ``cg_keep.cp_beat``
     - ``lengths``, ``mlane_stripe``
   * - a lane error on each word kind, CRC-8 and CRC-16 failures
     - ``cg_line_fault.cp_fault``, a code violation (bit flips or a burst of
       one word) on SOF, payload, END, ACK, NACK, FCT, ALIGN and IDLE and a
       silent byte on SOF, payload, END, ACK, NACK and FCT, with
       ``cg_counter.cp_nonzero`` for ``rx_error``, ``crc8_err`` and
       ``crc16_err``
     - ``single_errors``, ``recovery_time``, ``qos_stats``
   * - bursts of up to four words passing the disconnect threshold
     - ``cg_line_fault.cp_burst``, bursts of 2, 3 and 4 words
     - ``bursts``, ``nack_hit``
   * - lane disconnect and reinitialization with nothing lost
     - ``cg_counter.cp_nonzero.lane_disconnect``
     - ``loss_link_reset``, ``mlane_hot_spare``, ``qos_stats``, ``reinit``
       and others
   * - standby start
     - ``cg_case.cp_case.standby``: a LANE_STATE read that shows STANDBY
     - ``standby``
   * - each reset of one domain alone under traffic, at either end, with an
       access in the first cycle after it
     - ``cg_reset.x_end_domain`` (a reset of one domain while the other three
       are out of reset and an AXI transfer took place within 200 link
       cycles) and ``cg_reset_access.x_end_domain`` (an APB setup phase at
       the first or second user edge after that reset ends), for both ends
       and both domains
     - ``loss_link_reset``, ``loss_far_reset``, ``loss_user_reset``
   * - correctable and uncorrectable errors in every buffer
     - ``cg_buffer_fault.x_buffer_severity``, with ``cg_counter`` bins
       ``edac_correct`` and ``edac_fail``
     - ``loss_edac_correct``, ``loss_edac_fail``, ``loss_rx_stall``
   * - a lane reinitialization under traffic at LANES=4
     - ``cg_case.cp_case.reinit_under_traffic``
     - ``reinit`` at LANES 4, ``mlane_hot_spare``, ``qos_shares``
   * - hot-spare takeover, cold-spare promotion, one-way lanes
     - ``cg_case.cp_case`` bins ``hot_spare_takeover`` (a change of the
       transmit map in ALIGN that keeps its lane count, made for an automatic
       request), ``cold_spare_promotion`` (a lane powered down after the link
       came up that joins a transmit map) and ``one_way_lane`` (a lane quiet
       or powered down for 1,000 cycles at one end while the far end sends on
       it)
     - ``mlane_hot_spare``, ``mlane_fail_in_change``, ``mlane_cold_spare``,
       and ``mlane_one_way`` (see below)
   * - every LSET word damaged once, both ends asking at once
     - ``cg_line_fault.cp_fault`` bins ``lset_request_damaged``,
       ``lset_accept_damaged``, ``lset_refuse_damaged``,
       ``lset_roles_damaged``, ``lset_directions_damaged`` and
       ``lset_interval_damaged``, and
       ``cg_case.cp_case`` bins ``both_ends_ask`` and ``lset_refused``
     - ``mlane_lset_damage``, ``mlane_manual_both`` and the lane failure
       tests
   * - babbling isolation, reservations, time slots
     - ``cg_case.cp_case`` bins ``isolated_vc``, ``isolated_broadcast``,
       ``isolation_cleared`` and the committed settings
       (``reservation_commit``, ``priority_commit``, ``slot_mask_commit``,
       ``threshold_commit``, ``broadcast_cfg_commit``), and
       ``cg_counter.cp_nonzero.babble``
     - ``qos_babble``, ``qos_stats``, ``qos_shares``, ``qos_reconfig``,
       ``qos_live``
   * - broadcast receive FIFO overflow
     - ``cg_counter.cp_nonzero.bcast_drop``
     - ``qos_bcast``, ``qos_stats``, ``loss_user_reset`` with
       ``+BROADCAST``

The other bins record outcomes that the tables name in passing: a lane set
that shrinks or grows for an automatic request (``degrade``, ``rejoin``), a
manual swap, a commit read back as done or refused, an error end beat at an
RX AXI port, and every other statistics counter read as nonzero. A change of
a transmit map is named by the request that is pending when it appears on the
line, or by the last one answered, because an end can switch before its
answer is sent.

The testbench prints ``cover: <bin> first hit at link cycle <n>`` the first
time each bin of ``cg_case`` is hit, so the log of a failing test still shows
what it reached. A failing test keeps no coverage data.

``make coverage`` after a full ``make test`` (303 passing tests in every
build, the four failing known issues keeping no data) hit all 130 bins. The 16 bins of
``cg_length.cp_beat_residue`` above 15 are reached only by the ``LANES=8``
build.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Bins hit
   * - ``cg_length``
     - 39 of 39
   * - ``cg_keep``
     - 3 of 3
   * - ``cg_line_fault``
     - 23 of 23
   * - ``cg_reset``
     - 8 of 8
   * - ``cg_reset_access``
     - 8 of 8
   * - ``cg_buffer_fault``
     - 11 of 11
   * - ``cg_counter``
     - 12 of 12
   * - ``cg_case``
     - 25 of 25

No bin is listed in ``scripts/coverage.py`` as not covered.

A bin shows that the case took place, not that it was checked. The test that
hits it does the checking.
