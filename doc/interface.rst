Ledger-MLI interface specification
==================================

Ledger-MLI joins a local device to a remote one over one to eight serial lanes.
Each lane is an 8b/10b PHY that presents one 32-bit word per cycle of the link
clock. User data enters and leaves on one AXI4-Stream port per virtual channel
(VC) in each direction. Packets are cut into frames, numbered, protected by
CRC-16 and kept in a retry buffer until the far end acknowledges them. Frames
are striped word by word over the active lanes, and a damaged or lost frame is
sent again, so a transient error costs time but never data.

This document gives everything that can be seen at the ports and registers.
Both ends of a link run the same design, so every rule below applies to both.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default
     - Meaning
   * - ``LANES``
     - 1 to 8
     - 4
     - lanes, and AXI width in 32-bit words
   * - ``VCS``
     - 1 to 8
     - 4
     - virtual channels
   * - ``RX_FRAMES``
     - 2 to 16
     - 16
     - receive buffer per VC, in units of 256 bytes
   * - ``TX_FRAMES``
     - 2 to 8
     - 4
     - transmit buffer per VC, in units of 256 bytes

Derived sizes:

* A row is ``LANES`` words. A buffer unit of 256 bytes is
  ``UNIT_ROWS = ceil(64 / LANES)`` rows.
* ``FRAME_WORDS`` is the smaller of 64 and ``32 * LANES``, rounded down to a
  multiple of ``LANES`` (32, 64, 63, 64, 60, 60, 63 and 64 words for ``LANES``
  1 to 8). ``FRAME_ROWS = FRAME_WORDS / LANES``.
* ``RX_REGION_ROWS = RX_FRAMES * UNIT_ROWS`` and
  ``TX_REGION_ROWS = TX_FRAMES * UNIT_ROWS`` rows per VC.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``i_link_clk``
     - in
     - link word clock, 78.125 MHz (3.125 Gbit/s lanes, 40-bit coded words)
   * - ``i_link_rst_n``
     - in
     - synchronous active-low reset of the link domain
   * - ``i_user_clk``
     - in
     - user and management clock, 96 MHz
   * - ``i_user_rst_n``
     - in
     - synchronous active-low reset of the user domain

The two clocks are unrelated. The PHY interface, the lane, multi-lane and retry
layers, the scheduler and the link side of every buffer run on ``i_link_clk``.
The AXI ports, the broadcast port, APB and the interrupt run on
``i_user_clk``. Each reset must be held for at least four cycles of its own
clock.

Each reset input is registered once inside the block. That flop resets the
logic of its domain, including the domain's side of every crossing, and closes
the domain's ports, so no output depends on a reset input through logic. A
domain therefore enters and leaves reset one cycle after its reset input, as
given under Resets.

Ports
-----

Arrays are packed, lane or VC index outermost (``o_phy_tx_data[lane][31:0]``,
``i_tx_tdata[vc][32*LANES-1:0]``).

PHY interface (link clock)
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``o_phy_tx_data``
     - LANES x 32
     - word to send. Byte 0 is bits [7:0] and is sent first.
   * - ``o_phy_tx_k``
     - LANES x 4
     - bit i set: byte i is a K character
   * - ``o_phy_tx_quiet``
     - LANES
     - transmitter in electrical idle. The far receiver loses signal.
   * - ``o_phy_pd``
     - LANES
     - lane PHY powered down in both directions
   * - ``i_phy_rx_data``
     - LANES x 32
     - received word, bytes in the order received
   * - ``i_phy_rx_k``
     - LANES x 4
     - K flag per received byte
   * - ``i_phy_rx_cv``
     - LANES x 4
     - code violation or running-disparity error per received byte
   * - ``i_phy_rx_lol``
     - LANES
     - loss of lock. Data, K and code-violation flags are ignored while it is
       asserted.

The PHY keeps 10-bit symbol alignment but not word alignment, so a received
word may start at any byte of a sent word. Its elastic buffer may drop or
repeat one word of an ALIGN pair and nothing else.

When the far transmitter goes quiet, the PHY must assert ``i_phy_rx_lol``
within 64 link cycles after the first quiet bit reaches its input. The
hot-spare takeover after a far end goes quiet depends on this bound (see
Takeover budget). A PHY that takes longer adds its excess to that takeover.

AXI4-Stream ports (user clock)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``i_tx_tvalid``, ``o_tx_tready``
     - VCS
     - transmit handshake per VC
   * - ``i_tx_tdata``
     - VCS x 32*LANES
     - transmit data. Packet byte n is beat n / (4*LANES), byte n mod
       (4*LANES) of ``tdata``, byte b at bits [8b+7:8b].
   * - ``i_tx_tkeep``
     - VCS x 4*LANES
     - byte enables, read on the beat with ``tlast`` only
   * - ``i_tx_tlast``
     - VCS
     - last beat of a packet
   * - ``i_tx_tuser``
     - VCS
     - on the last beat: the packet is in error and ends with an error end
   * - ``o_rx_tvalid``, ``i_rx_tready``
     - VCS
     - receive handshake per VC
   * - ``o_rx_tdata``, ``o_rx_tkeep``, ``o_rx_tlast``
     - as above
     - received data, same layout
   * - ``o_rx_tuser``
     - VCS
     - on the last beat: the packet ended with an error end

Every transmit beat without ``tlast`` carries ``4*LANES`` bytes whatever its
``tkeep``. On the last beat the packet ends at the highest byte whose ``tkeep``
bit is set, and a last beat with ``tkeep`` zero carries one byte. A packet is
1 byte or longer, with no upper limit.

Every receive beat without ``tlast`` is full (``tkeep`` all ones). The last
beat of a good packet has ``tkeep`` set for exactly the bytes of the packet in
that beat. The last beat of a packet that ended in error has ``tuser`` set. An
error end that replaces lost data (see Error outcomes) is a beat with
``tlast`` and ``tuser`` set and ``tkeep`` zero, and its data is undefined.
While ``o_rx_tvalid`` is low, ``o_rx_tlast`` and ``o_rx_tuser`` are 0 and
``o_rx_tkeep`` is all ones, and ``o_rx_tdata`` is undefined.

Broadcast port (user clock)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``i_bc_tx_valid``, ``o_bc_tx_ready``
     - 1
     - send a broadcast message
   * - ``i_bc_tx_channel``, ``i_bc_tx_data``
     - 8, 64
     - its channel and data
   * - ``o_bc_rx_valid``, ``i_bc_rx_ready``
     - 1
     - a received message
   * - ``o_bc_rx_channel``, ``o_bc_rx_data``
     - 8, 64
     - its channel and data

APB4 port (user clock) and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``i_apb_psel``, ``i_apb_penable``, ``i_apb_pwrite``, ``i_apb_paddr[11:0]``,
``i_apb_pwdata[31:0]``, ``i_apb_pstrb[3:0]``, ``i_apb_pprot[2:0]``,
``o_apb_pready``, ``o_apb_prdata[31:0]`` and ``o_apb_pslverr`` follow AMBA APB4.
Registers are 32 bits at word addresses. ``pstrb`` is ignored and every write
writes the whole register. ``pprot`` is ignored. An address with no register
reads zero, ignores writes and completes without error. ``o_irq`` is a level
interrupt, high while any enabled status bit is set.

Words
-----

A lane carries 32-bit words with four K flags. A control word has a K
character in byte 0 and data bytes elsewhere (K flags ``4'b0001``). A data word
has no K flags. Every control word except IDLE and the frame end word protects
bytes 0 to 2 with a CRC-8 in byte 3.

.. list-table::
   :header-rows: 1

   * - Word
     - Byte 0
     - Byte 1
     - Byte 2
     - Byte 3
   * - IDLE
     - K28.5 (0xBC)
     - [3] alternation bit, others zero (0x00 or 0x08)
     - 0x00
     - 0x00
   * - INIT1, INIT2, INIT3
     - K28.5 (0xBC)
     - [1:0] step 1, 2 or 3, [2] link-reset flag, [3] alternation bit, others
       zero
     - [2:0] sender lane number, others zero
     - CRC-8
   * - ALIGN
     - K28.1 (0x3C)
     - sender TX lane map, bit per lane
     - [7] second word of the pair, [6] switching pair, [3:0] low bits of the
       tag of the set in force, others zero
     - CRC-8
   * - SOF
     - K27.7 (0xFB)
     - [2:0] VC, [6] first frame of a packet, [7] broadcast, others zero
     - [5:0] sequence number, others zero
     - CRC-8
   * - END
     - K29.7 (0xFD)
     - [7:6] kind (01 EOF, 10 EOP, 11 EEP, 00 invalid), [1:0] valid bytes of
       the last payload word minus one, others zero
     - CRC-16 [15:8]
     - CRC-16 [7:0]
   * - ACK
     - K28.0 (0x1C)
     - [5:0] next expected sequence number
     - 0x00
     - CRC-8
   * - NACK
     - K28.2 (0x5C)
     - [5:0] expected sequence number
     - [3:0] recovery number
     - CRC-8
   * - FCT
     - K28.3 (0x7C)
     - [6:4] VC, [3:0] credit limit [11:8]
     - credit limit [7:0]
     - CRC-8
   * - LSET
     - K28.4 (0x9C)
     - [1:0] 1 request, 2 accept, 3 refuse, [2] automatic, [3] master,
       [4] warm-up (see Commits), others zero
     - [7:0] tag
     - CRC-8
   * - LSET roles
     - K28.6 (0xDC)
     - roles of lanes 0 to 3, two bits each, lane 0 in [1:0]
     - roles of lanes 4 to 7
     - CRC-8
   * - LSET directions
     - K23.7 (0xF7)
     - directions of lanes 0 to 3, two bits each
     - directions of lanes 4 to 7
     - CRC-8
   * - LSET interval
     - K30.7 (0xFE)
     - ALIGN interval in rows
     - 0x00
     - CRC-8

K28.5 and K28.1 contain the comma. Any other K character, a K flag on bytes 1
to 3, a K28.5 word that is neither one of the two IDLE words nor an INIT word,
or an ALIGN or INIT word whose CRC-8 fails is a lane error.

Roles are 0 active, 1 hot spare, 2 cold spare, 3 off. Directions are 0 both,
1 outbound only, 2 inbound only.

CRC-8 uses the polynomial x^8 + x^2 + x + 1 (0x07), initial value 0xFF, no
reflection and no final XOR. It runs over bytes 0, 1 and 2 in that order, most
significant bit of each byte first.

CRC-16 uses the polynomial x^16 + x^12 + x^5 + 1 (0x1021), initial value
0xFFFF, no reflection and no final XOR, most significant bit of each byte
first. It runs over the four bytes of the SOF word, the four bytes of every
payload word (unused bytes of the last word are sent as zero and included),
then bytes 0 and 1 of the END word, each word byte 0 first. The result is
placed in bytes 2 and 3 of the END word. Because bytes 0 and 1 of the END word
are covered, a change of the end kind or of the byte count fails the CRC.

Scrambling and alternation
~~~~~~~~~~~~~~~~~~~~~~~~~~

A healthy lane never carries a long run of equal words, which lets the
receiver find a stuck lane by such a run (see Lane errors and disconnection).
Two rules keep runs short.

Every K28.5 word that a lane sends (IDLE and INIT) carries the alternation bit
in byte 1 bit 3, and the lane inverts it from one K28.5 word that it sends to
the next. The receiver accepts either value.

Data words (no K flags) are scrambled in the lane layer. Each lane has a
31-bit linear feedback shift register with the polynomial x^31 + x^28 + 1. A
step shifts the register left by one bit and puts bit 30 XOR bit 27 into bit 0,
and that new bit is the step's output. The seed of lane n is 0x05A5_A5A5 with
n XOR-ed into bits 30:28, so it is never zero.

The transmitter loads the seed with every regular ALIGN word that it sends
and steps the register 32 times with every other word that it sends, data,
control and switching ALIGN words alike. The output of step j masks bit j of a
data word (XOR). The first word after a regular pair is therefore always
masked from the seed. Control words are sent unchanged. The mask never repeats
from one word to the next, because a 31-bit register with a primitive
polynomial never shows the same 32 output bits twice in a row, so a constant
payload word never forms a run of two equal words on the line.

The receiver runs the same register over the aligned words that it receives,
and descrambles every data word with it. It loads the seed at the first word
after each run of regular ALIGN slots (below), which is where the transmitter
loaded it, and where the follower of a missing pair was due (see Lane errors
and disconnection). A regular slot holds the register. Every other word steps
it once for each word that the far end sent in its place. That is once for a
data, control or damaged word. A good switching ALIGN word steps it once, but
not at all when it repeats the word before it (the PHY repeated it), and twice
when it is a second word that follows neither a first word of its pair nor a
damaged word (the PHY dropped the first).

Words are numbered from the last load, which is word 0, and counted as the far
end sent them, in the same way. The gap that follows a regular pair is the
interval of the lane-set table whose tag the pair carries (see Striping). A
lane takes the interval of a tag at its first good ALIGN word with that tag.
It is the interval of the newest table that is agreed or requested and whose
ALIGN rows from the far end this end still awaits, when the tag is that
table's, and the interval of the lane set in force at this end's receiver
otherwise. At each load, P becomes the interval of the newest tag that the
lane has seen, and the far end's next regular pair is due at word P. P is
known from the first good regular ALIGN word after lock. Loss of lock clears
it. A word is a regular ALIGN slot if it is one of these:

1. A good regular ALIGN word.
2. A damaged word numbered P, when P is known and no regular slot has come
   since the load. It took the place of the first word of a lost pair.
3. A damaged word directly after a good regular ALIGN word with the
   second-word bit clear, or directly after a slot of the second kind. It took
   the place of the pair's second word.

A good switching ALIGN word is a switching slot, and so is a damaged word
directly after a good switching ALIGN word with the second-word bit clear.
Switching slots neither end nor extend a run of regular slots.

Because a load follows the end of a run, an ALIGN word of a regular pair that
the PHY drops or repeats changes nothing, and a damaged word damages no other
word. A switching ALIGN word that the PHY drops or repeats changes nothing
either, because the words are counted as sent. These rules keep the receiver
in step after any single damaged word and after any burst of up to four words,
wherever it falls around a regular or a switching pair. When the PHY drops or
repeats a word of the same pair that such a burst hits, or drops the first
word of a switching pair that directly follows a burst, the load or the count
can be one word off. The data words of that lane are then wrong until its next
regular pair, and their frames fail the CRC-16 check and are sent again, so
nothing is lost, but the recovery can take up to one ALIGN interval longer.

The word passed to the multi-lane layer is the descrambled data word, or the
control word as received. A damaged word that is an ALIGN slot reads as K28.1,
and a damaged word elsewhere never does, so that deskew takes exactly the
slots out of the stream (see Deskew).

Frames
------

A data frame is a SOF word, 1 to ``FRAME_WORDS`` payload words and an END
word. A packet is carried by one or more frames of its VC. The first has the
first-of-packet bit, all but the last end with EOF, and the last ends with EOP
or, for a packet in error, EEP. A frame ending with EOF carries exactly the
frame limit in words (below) that was in force when the transmitter took it,
so frames fill whole rows and only the last frame of a packet can end in the
middle of a row. Frames of different VCs interleave at frame boundaries.

The frame limit is the smaller of ``FRAME_WORDS`` and ``32 * K``, where K is
the number of active lanes in the transmit direction, rounded down to a
multiple of ``LANES``. It keeps a degraded link inside its recovery budget. A
replayed frame keeps the length it was first sent with. While the link is up,
a switch of the lane set that changes the limit waits until the frames taken
with the old limit have left (see Lane sets), so every new frame whose SOF
follows the switching ALIGN rows carries the new limit.

A broadcast frame has the broadcast bit, VC 0, the first-of-packet bit, exactly
three payload words and EOP. Word 0 carries the channel in bits [7:0] and zero
elsewhere, word 1 data bits [31:0] and word 2 data bits [63:32].

Every data and broadcast frame carries the next 6-bit sequence number of the
sender. Data and broadcast frames share one sequence.

Control words (ACK, NACK, FCT, LSET) are placed between frames or between rows
of a frame, never between the words of one row.

Lane layer
----------

Lane states
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Transmitter
     - Leaves when
   * - OFF
     - quiet, PHY powered down
     - the lane is given a role other than off or cold spare
   * - STANDBY
     - quiet
     - a good INIT word is received (to INIT1)
   * - INIT1
     - INIT1
     - 8 good INIT words of any step in a row (to INIT2)
   * - INIT2
     - INIT2
     - 8 good INIT2 or INIT3 words in a row (to INIT3)
   * - INIT3
     - INIT3
     - 8 good words in a row that are INIT3 or words of an active lane
       (to ACTIVE)
   * - ACTIVE
     - IDLE, ALIGN and link words
     - a disconnect (to QUIET)
   * - QUIET
     - quiet
     - after ``QUIET_TIME`` cycles (to INIT1)

Out of reset a lane enters OFF if its role is off or cold spare. Otherwise it
stays in QUIET for ``QUIET_TIME``, so that a far end still in ACTIVE loses lock
too, and then enters STANDBY if its standby bit is set and INIT1 otherwise. A
lane that leaves OFF goes the same way without the quiet period. A lane error or an INIT word with
another lane number restarts the run count of the INIT states. Loss of lock in
INIT2 or INIT3 returns the lane to INIT1. A lane that spends 4,096 cycles in
INIT2 or INIT3 without moving on returns to INIT1.

A lane in ACTIVE uses its direction. An inbound-only lane keeps its
transmitter quiet. An outbound-only lane ignores its receiver: it reports no
lane errors and does not disconnect on loss of lock, missing ALIGN pairs or the
error threshold, and it keeps looking for commas as outside ACTIVE. It still
disconnects on a good INIT1 or INIT2 word, so a far end that restarts the lane
wakes it too. Every lane initializes in both directions. A lane in ACTIVE whose
direction changes to use a direction that has gone quiet goes to QUIET and
initializes again, and this is not counted as a disconnect.

INIT words carry the link-reset flag from a reset of the link domain until the
lane first reaches ACTIVE. When a good INIT word with the flag arrives while no
lane of the receiving end is ACTIVE, the receiving end performs a link reset of
its link layer and its lane set (see Resets). An outbound-only lane does not
count here, because it stays ACTIVE until the far end's INIT words reach it.

Word alignment
~~~~~~~~~~~~~~

Outside ACTIVE the receiver looks for K28.5 or K28.1 in any byte position and
rotates the byte stream so that the comma lands in byte 0. The rotation is
taken from the latest comma seen before ACTIVE and is kept in ACTIVE, where a
comma in any other position is a lane error. Loss of lock clears it.

Lane errors and disconnection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In ACTIVE, a cycle is a lane error if its word has a code violation, a K flag
outside byte 0, an unknown K character, a bad K28.5 word, a bad ALIGN CRC-8 or
a misplaced comma, if it is a repeat (below), or if an ALIGN pair is missing.
Each lane-error cycle counts once in that lane's RX_ERROR and marks the word as
damaged for the layers above.

A repeat is a control word other than K28.5 and K28.1 words (IDLE, INIT and
ALIGN) that has no other lane error and equals the word received on the same
lane in the cycle before, in all four bytes, K flags and code-violation flags.
The transmitter never sends such a word twice in a row on one lane (see
Striping), and the PHY repeats only ALIGN words, so a repeat comes from a stuck
lane or a fault. Because a repeat is damaged, a stuck lane never delivers a
second copy of an ACK, NACK, FCT, LSET, SOF or END word to the layers above,
however long it stays stuck.

The missing-pair rule uses the word numbers, ALIGN slots and seed loads of
Scrambling and alternation. It follows the interval that the far end sends at,
which the tags in its ALIGN words name. ``ALIGN_INTERVAL`` is agreed with the
far end as part of the lane-set table (see Lane sets), so a commit of it at one
end makes no lane count an error. A regular pair is missing in two cases:

* Its run of regular slots holds no good ALIGN word (a lost pair). The first
  word after the run has the missing-pair error.
* No regular slot has come by word P + 2. That word has the missing-pair error,
  and the seed is loaded there, where the follower of the pair was due.

The rule starts only at the first good ALIGN word that the lane receives in
ACTIVE. Before that word no pair is missing and no pair counts toward a stuck
lane. A lane leaves ACTIVE at loss of lock, so after lock returns the rule
starts again at its first good ALIGN word in ACTIVE. A word that has the
missing-pair error and is damaged as well is one lane-error cycle.

Deskew adds its own lane error to RX_ERROR (see Deskew), in a later cycle than
the words of the lane and in one without another lane error of that lane. A
lane whose ALIGN pair brings no slot at all, while another lane of the receive
set brings its pair, gets one such error, unless Deskew reads the words in
place of the pair as damaged words. These rules give the count of a burst:

* A burst that damages a regular ALIGN pair counts each damaged word, plus the
  missing-pair error when no good ALIGN word of the pair is left and the load
  after it is not damaged. The load after a lost pair is where the pair's
  first follower was due. A burst that damages a switching pair counts only
  its damaged words. In both cases the lane also gets the deskew error when
  Deskew drops the words in place of the pair, or when it is a hot spare that
  leaves the set for want of a mark (see Deskew). A damaged word after the
  burst (a disparity error found one symbol late) counts like any other.
* A burst that straddles an edge of the error window counts in RX_ERROR in
  full. The window only decides the disconnection, and each window compares
  its own part of the burst with ``ERROR_THRESHOLD``.
* A burst that damages words on two lanes counts on each lane separately, in
  that lane's RX_ERROR.

Errors are counted in consecutive windows of ``ERROR_WINDOW`` cycles, the first
starting when the lane enters ACTIVE. A count
above ``ERROR_THRESHOLD`` within one window disconnects the lane. The default
threshold lets a burst of four damaged words pass. Loss of lock in ACTIVE and a
stuck lane (below) disconnect at once. A good INIT1 or INIT2 word in ACTIVE
also disconnects at once, because the far end has restarted its handshake. Each
disconnect counts once in LANE_DISCONNECT and takes the lane to QUIET, so the
far end loses lock too. A lane-only reinitialization keeps all link-layer
state.

A run is a sequence of words in ACTIVE that are equal in all four bytes, K
flags and code-violation flags, as received before descrambling, and its
length counts its first word. A run of 16 words is a stuck lane, whatever the
word, and the lane disconnects at the 16th word. A stuck lane repeats the last
word that reached its receiver, so the run reaches 16 words within 15 words of
the failure, at any ``ALIGN_INTERVAL`` and any ``ERROR_THRESHOLD``.

A healthy lane sends no run longer than two words. IDLE and INIT words
alternate, no lane sends a control word other than IDLE and ALIGN twice in a
row (see Striping), the two ALIGN words of a pair differ in byte 2 and the PHY
repeats at most one of them, and a constant payload forms no run (see
Scrambling and alternation). A payload that varies forms a run of 16 only if
it follows the scrambler's own output on that lane, a chance of 2^-480 for
random data.

Missing ALIGN pairs at two regular pair positions in a row are a stuck lane as
well, and a good ALIGN word between them ends the count. Each missing pair is a
lane error. A regular pair is found missing by word P + 2, and the next one is
due P + 2 words after that, so this rule finds a lane that fails with a
changing pattern of undamaged words, damaged words or both within
``2 * ALIGN_INTERVAL + 9`` words of the first word of the failure. The lane
disconnects two link cycles after the word in that position is at the PHY
port.

Multi-lane layer
----------------

Striping
~~~~~~~~

The transmitter sends one lane row per cycle on the K lanes that are active in
its transmit direction. Word j of a lane row goes to the j-th active lane in
ascending lane order. Frame words are taken in order, K per cycle, and IDLE
fills the row when fewer are ready. After every ``ALIGN_INTERVAL`` lane rows it
sends two ALIGN rows on every lane that is up (lane state ACTIVE), so the far
end sees them on active, hot and retiring lanes alike. Hot spares send IDLE in
all other rows. Cold spares and off lanes are powered down.

``ALIGN_INTERVAL`` must be 40 or more, so that regular pairs are more than
twice the deskew range of 18 words apart. The pair of a lane-set switch can
follow a regular pair more closely (see Deskew for how a joining lane tells
them apart).

The gap after a regular pair is the interval of the lane-set table whose tag
the pair carries, so a new interval takes effect from the first regular pair
with the new tag. The ALIGN pair of a lane-set switch (a switching pair, with
byte 2 bit 6 set) is sent at once (see Lane sets), but never next to a regular
pair. It waits until a row that is no ALIGN row lies between it and the
regular pairs on either side, which delays it by two rows at most. A regular
pair that comes due while a switch waits carries the new map and tag itself,
and no switching pair follows. A switching pair does not move the regular
pairs, and its rows count toward the interval like any other row.

NACK words are sent as a whole lane row, the same word on every active lane,
and while the link is down on every hot lane as well (see Failure handling).
LSET words are sent as whole lane rows on every active and hot lane. ACK and
FCT words take one slot of a lane row like frame words.

No lane carries the same control word other than IDLE and ALIGN in two
consecutive words, which the receiver relies on to reject repeats (see Lane
errors and disconnection). A stripe word that would repeat the word that its
lane carried in the row before waits for the next row, and IDLE fills the rest
of the row. A NACK or LSET row that would repeat the word of any of its lanes
waits one row, and a row of IDLE is sent in its place. Both cases need the same
word twice within one row time, which the ACK and FCT rate limits, the NACK
repeat interval and the sequence numbers in SOF words make rare.

Deskew
~~~~~~

Each receiving lane that is active or hot writes its words into a deskew FIFO
of 32 words. ALIGN slots (see Scrambling and alternation) are not written, and
the first word after a run of slots is marked. Any other damaged word is
written in its place as a damaged word, whatever it reads, so a damaged word
that reads as K28.1 does not shift its lane. The lanes of the receive map in
force are read together, one word each per row, and they are released together
at the marked words. Marks up to 18 words apart are absorbed, which covers 16
words of skew widened by an ALIGN word dropped on one lane and one repeated on
another. Skew is counted at the PHY port between the cycles in which the lanes
complete the same sent word, so a lane that the PHY presents rotated counts one
word later. A lane that reaches its mark more than 18 words away from the
others has a lane error, and it is realigned at its next ALIGN pair.

A hot spare is kept in step with the map lanes without holding them up. Its
word of a row is read with the row when it has arrived, and is dropped on
arrival otherwise, so a spare that trails the map adds nothing to the latency
of the rows. A spare whose mark comes more than 18 words after a release of
the map lanes, or waits for one more than 28 words, has a lane error and leaves
the set until its next ALIGN pair. When a spare's mark has waited more than 18
words while a map lane brings neither words nor a mark, as a lane stuck on an
ALIGN word does, that map lane has the lane error and leaves the set instead.
When the ALIGN words of a release name a spare in the new map, the release
waits up to 18 words for the mark of that spare. From then on the rows are read
at the pace of the new map, so they take on the skew of a spare that trailed.
When no lane of the map is left in the set, as after a failure, the lanes that
remain are read together from the row after the last one read.

A map lane whose ALIGN pair brings no slot stays in the set. When another
lane is at its mark as the lane is read, the damaged words in place of the pair
are dropped, two at most, and the next word of the lane is released with the
marks. A mark that the lane already holds for a later pair (another tag or
kind, as for the regular pair a few rows after a lost switching pair) is kept
for that pair. This counts the deskew error of Lane errors and disconnection. If the
PHY dropped or repeated a word of that pair, the words of the lane can be one
word early or late until its next ALIGN pair (see Scrambling and alternation).
When no other lane is at its mark, as with a single map lane and no hot spare
in step with it, the words in place of the pair are read as damaged words of
the lane and no deskew error is counted.

A lane that joins a running set is taken in at an ALIGN pair whose mark it
reaches within 18 words of the marks of the set, and whose tag (the low four
bits in the ALIGN words) and kind (the switching bit) equal those of the marks
that the set releases. A switching pair carries a tag that differs from the
pair before it, and the regular pair after it carries the same tag but is
regular, so a lane that comes up a few rows before or after a switching pair
is not taken in at the wrong one of the two pairs. It keeps its mark and joins
at a later pair. Without a running set, a lane is taken in only if its tag and
kind equal those of every lower lane with a mark. A mark whose ALIGN slots
were all damaged carries no tag and is judged by its position alone. The set waits up to 18 words
for the mark of a joining lane, but only for a lane that has already shown a
mark since it came up, so a lane that trails the set can take until its second
ALIGN pair to join. Rows of the set are delayed by the words waited, and the delay drains by
two words at each later ALIGN pair. A lane that leads the set must hold its
words until the set reaches its mark, so it joins once the delay of the set
plus its own lead is 28 words or less.

The lane map in the ALIGN words applies to the rows that follow them. Words
from the lanes in the map are read in ascending lane order. IDLE words are
dropped, control words are taken out and decoded, and frame words are
reassembled into rows.

Retry layer
-----------

Transmitter
~~~~~~~~~~~

The transmitter numbers frames with a 6-bit sequence number and keeps every
frame that is not yet acknowledged in a retry buffer of 16 frames, so at most 16
frames are outstanding and the transmitter stalls at that point. The oldest
unacknowledged number is A and the next new number is N, so the window is A to
N modulo 64, both included.

An ACK carries the receiver's next expected number. An ACK whose number lies in
the window moves A to it. Others are ignored. An ACK that moves A past the
frame being replayed moves the replay on to A, so an acknowledged frame is not
sent again.

A NACK carries the receiver's expected number and a 4-bit recovery number. The
transmitter acts on a NACK whose recovery number differs from that of the last
NACK it received, whether acted on or not, and whose number lies in the window.
It records the recovery number of every NACK with a good CRC-8. Acting on a
NACK, it sets A to the named number, abandons the frame in progress at once,
and sends again every frame from A up to N, then continues with new frames.
Frame words that are already queued for the lanes are dropped with it, so the
replay does not wait behind them. Control words queued among them still go out
in order. An abandoned frame is not ended. The receiver ends it at the next
SOF.

An abandoned new frame is not lost. The rows of it that were not yet read from
the transmit buffer are moved into the retry buffer while the frames before it
are replayed. When the replay reaches that frame, it sends the rows that are
already in the retry buffer and goes on with the rest from the transmit buffer
as for a new frame, so the replay does not wait for the rest of the frame.

When frames are outstanding and A has not moved for ``ACK_TIMEOUT`` cycles,
the transmitter sends again every frame from A, starting at the next frame
boundary. The count runs only while frames are outstanding and the link is
up. It starts again when A moves, and is held while a replay waits or runs, so
it starts again once the replay has sent its last frame. An automatic lane-set switch also replays every frame from A.

RETRY counts at the transmitting end. A replay is counted when its first row
goes out to the lanes, whatever started it: a NACK acted on, the ACK timeout
or an automatic lane-set switch. A replay whose frames are all acknowledged
before then counts nothing. A NACK that is ignored, because its recovery
number equals the last one received or its number lies outside the window,
starts no replay and is not counted. A NACK acted on before a replay has sent its first
row, for example while the replay waits for a pending lane-set switch, joins
that replay, which counts once at most. A NACK acted on after that abandons
the replay, even when its first row has not yet reached the PHY port, and
starts a new one, which counts when its own first row goes out. With no frame
outstanding there is nothing to send again, so a switch then starts no
replay. The receiver that sends a NACK counts nothing in RETRY.

A replayed frame is the same frame again: the same SOF, the same payload rows
and the same end kind. A row of the retry buffer with an uncorrectable error
is sent with the data read, and that frame then ends with EEP and a correct
CRC-16, with the same number of rows as the original. EDAC_FAIL counts it once.

Receiver
~~~~~~~~

The receiver holds the expected sequence number E and accepts only a frame
numbered E.

* A good frame numbered E is accepted, and E advances.
* A frame whose number is 1 to 16 behind E is a duplicate. It is dropped and
  acknowledged again.
* Any other number, a bad SOF CRC-8, a bad CRC-16, a damaged word inside the
  frame, an END with kind 00, an EOF frame whose word count is not a multiple of
  ``LANES``, a frame longer than ``FRAME_WORDS`` or a payload word outside a
  frame puts the receiver in recovery.
* A SOF inside a frame ends the open frame, which is dropped without raising
  recovery, and the new frame is checked as usual. The transmitter cuts a frame
  only when it acts on a NACK, and by then the receiver may have left that
  recovery already. Raising a new one would make the transmitter cut the next
  frame again, and so on without end. A broadcast frame
  that is not exactly as described under Frames does too.

On entering recovery the receiver increments its recovery number, drops the
frame in progress and sends NACK with E and that number. A lane error inside a
frame raises recovery at once, without waiting for the END. A damaged word
between frames raises nothing, because a lost SOF shows up at the next frame or
as an ACK timeout.

While in recovery the receiver drops every frame except duplicates, which it
acknowledges again as usual, repeats its NACK every
``NACK_REPEAT`` cycles with the same recovery number, timed from the start of
the recovery (a repeat that waits for another row leaves late and does not
move the next), and leaves recovery when
a good frame numbered E is accepted. It starts a new recovery (the next
recovery number) when a frame numbered E arrives damaged, when a damaged SOF
arrives, or when ``RECOVERY_TIMEOUT`` cycles pass without frame E. A SOF
with a bad CRC-8 is a damaged SOF. So is a SOF hit by a lane error, which the
receiver can't tell from any other damaged word, so it is taken as one at the
first frame word (payload or END) that follows a damaged word outside a frame.
That word starts one new recovery, and the rest of its frame is dropped.

The receiver sends ACK with E when E has moved since its last ACK or a
duplicate has arrived since then, and at most once every ``ACK_GAP`` cycles.

A control word with a bad CRC-8 is dropped and counts once in CRC8_ERR, and so
does a SOF with a bad CRC-8. A word that is already a lane error is not decoded
at all, so it counts in RX_ERROR and not in CRC8_ERR. CRC16_ERR counts each frame that is numbered E, has
a good SOF, reaches its END with no damaged word and fails its CRC-16.

The recovery number and the last received recovery number both reset to 0 on a
link reset, and the first recovery after it uses 1.

Packet state at the receiver
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each VC has an open packet from a first frame that ends with EOF until a frame
ending with EOP or EEP. A frame without the first bit that arrives while no
packet is open, or while the VC is discarding, is accepted, not stored, and
counts once in DROP_CONTINUATION. A VC discards after an EEP frame and after its
receive buffer was emptied in the middle of a packet, until a frame with the
first bit. A frame with the first bit that arrives while a packet is open ends
the open packet with an error end beat and counts once in DROP_RX_RESET. The
packet is ended when the frame's SOF is taken (a good SOF numbered E), so it
stays ended when that frame is then dropped or cut, and the frame that comes
again in the replay meets a VC with no packet open.

Such a frame needs one buffer operation for the error end row besides those of
its own rows, and the buffer takes one operation a cycle. When two or more
operations of earlier frames are still waiting for the buffer as its SOF is
taken, the frame is refused like a damaged frame and comes again in the
replay. This can happen only when such frames, or frames that are cut or
dropped, follow each other within a few cycles, and it never depends on the
user port.

Credit
------

Credit is counted per VC in rows of the receive buffer, because a frame takes
whole rows there. A frame of w payload words takes ceil(w / ``LANES``) rows. A
frame with the first bit is charged one row more, for the error end row that
its packet may need (see Packet state at the receiver). Broadcast frames use no
credit.

The receiver advertises a cumulative credit limit, modulo 4,096, in FCT words.
Its count is the rows freed since the last link reset plus
``RX_REGION_ROWS - 1``. Rows freed are:

* rows read by the user, which are the rows that the port's output queue of
  four beats has taken from the buffer, so the limit can run four rows ahead
  of the beats taken at the port;
* rows discarded by a flush;
* rows of accepted frames that were not stored, with the extra row of such a
  frame with the first bit;
* the extra row of a packet, when its EOP or EEP frame is stored or when the
  buffer is emptied while the packet is open.

An error end row that the receiver writes takes the extra row of the packet
that it ends, so it frees nothing until it is read. After a link reset the
rows still held in the buffer, and the error end rows that the reset makes,
count as negative freed rows. The limit is the highest count since the last
link reset, and never below zero, so it never goes back. The first limit after
a link reset is ``RX_REGION_ROWS - 1`` minus the rows held, error end rows
included, or zero where the rows held fill the region.

The receiver sends FCT for a VC when its limit has moved by ``FRAME_ROWS`` or
more since the last FCT it sent for that VC, and every VC, lowest first, once
every ``FCT_REFRESH + 1`` cycles. Right after a link reset it sends FCT for every VC.

The transmitter keeps the rows sent per VC, modulo 4,096, from zero at a link
reset, and a limit of zero until the first FCT. It starts a frame on a VC only
if the limit minus the rows sent is at least the current frame limit in rows
plus one, whatever the frame's length. It adds the rows it actually sends, and
one more for a frame with the first bit. Replays add nothing, because the
receiver rewound the rows of the frames it dropped.

Frame scheduler
---------------

At every frame boundary the transmitter picks the next frame. Replays go
first. Then a waiting broadcast message goes first unless the broadcast channel
is held by isolation. Then the VCs are picked. A VC is eligible when its
transmit buffer holds a full frame or a packet end, its credit covers a full
frame, the current time slot is set in its slot mask, and it is not held by
isolation. Among eligible VCs those with a positive bucket (below) go first,
then the higher ``PRIORITY`` value, then round-robin from the VC after the last
one served.

The pick for a frame boundary is made in the cycle before it. It uses the
readiness, credit, time slot and isolation of that cycle, and the buckets and
balances as they stood at the start of that cycle, with a frame started in that
cycle already charged. No pick is made in the cycle of a link reset, so no frame
starts in the cycle after one.

A new frame can start in every link cycle in which the frame before it issues
its last row, so frames of one row (short packets and broadcast messages at
``LANES`` of 3 or more) can start in consecutive cycles.

The time-slot index advances every ``SLOT_PERIOD`` cycles through 64 slots.

A commit's scheduler settings are used from the cycle in which the commit
reaches the link side. A frame that has started always finishes, so new
priorities and slot masks first decide a pick at the next frame boundary. New
reservations and thresholds act on the buckets from that cycle.

Reservations
~~~~~~~~~~~~

Each VC has a token bucket counted in 1/256 words. Every link cycle it gains
``RESERVATION * LANES``, whatever the number of active lanes, so a reservation
is a share of full-width bandwidth and holds when lanes are lost. When the
reservations add up to more than the remaining lanes carry, the VCs of higher
``PRIORITY`` keep their reservations and the lowest lose first. When a frame
ends, the bucket loses 256 per payload word of that frame. The bucket starts at
zero when the link domain is reset and is capped at ``512 * FRAME_WORDS``. It
is floored at -2^24, or at ``-512 * FRAME_WORDS`` while the VC's threshold is
zero. The shorter floor keeps a VC with detection off that has used spare
bandwidth from being held back for more than two frames of its reservation
once other VCs need theirs.

A link reset seen from the far end drops the frames in flight, and each frame
of the VC that has started and not yet ended is charged ``256 * FRAME_WORDS``.
A frame started in the cycle of the reset is dropped too and charged the same in
the cycle after. The balance (below) is therefore the same after the reset as
before it.

When the ``RESERVATION`` or ``PRIORITY`` of any VC changes, every VC bucket
above zero is set to zero in the cycle in which the new settings reach the link
side. Tokens saved under the old settings would otherwise let a VC that gained
priority hold off the others for several frames.

The balance of a VC is its bucket less ``256 * FRAME_WORDS`` for every frame of
the VC that has started and not yet ended. A frame is therefore charged a full
``FRAME_WORDS`` in the cycle it starts, and the words it did not carry come
back when it ends. The balance decides only whether an isolated VC may start a
frame (below).

The broadcast channel has its own bucket, reservation and threshold in the same
form, with three words (one broadcast frame) in place of ``FRAME_WORDS``, so its
cap is ``512 * 3``. A change of VC settings leaves it as it is.

Babbling isolation
~~~~~~~~~~~~~~~~~~

A VC whose bucket falls below ``-256 * THRESHOLD`` is isolated, counted once in
BABBLE and flagged in ISOLATION. An isolated VC is eligible only while its
balance is at least ``256 * FRAME_WORDS``, until software clears its flag. The
pick takes the balance at the start of its cycle (see Frame scheduler), so the
gain of that cycle and the words returned by a frame ending in it count one
cycle later, and a balance that a change of shares empties in that cycle does
not count. Isolation, by contrast, is taken as it stands at the end of the
cycle, so a frame end that isolates a VC already holds it in that cycle's pick.
A VC whose bucket is still below the threshold when its flag is cleared is isolated
again in the same cycle and counted again. A threshold of zero turns detection
off. The reservation is the rate a VC is expected to use, so a lone VC that runs
far past it is isolated even on an idle link. Because every frame in flight
holds a full ``FRAME_WORDS``, an isolated VC of short frames can fall below its
reservation.

An isolated VC never exceeds its reservation. For an isolated VC, let n be the
number of link cycles since the cycle in which its isolation was counted, and W
the payload words of the frames that the transmitter started on that VC in
those n cycles. In every link cycle until its flag is cleared,

   256 * W <= G

where G is the sum of ``RESERVATION * LANES`` over the n cycles (``RESERVATION
* LANES * n`` while the reservation is unchanged). The broadcast channel obeys
the same rule with its own reservation. Replays are not started frames and do
not count. A reset of the link domain ends the isolation.

The rule holds where frames start. At the transmit PHY port a frame's SOF
leaves a few cycles after it starts, and frames started before the isolation
can leave after it. A check at the port counts W over the new data frames of
the VC (sequence numbers not sent before) by their SOF, and it may allow for
the frames of that VC already started at the isolation, which the transmitter
limits to ``14 * LANES + 32`` payload words.

VC buffers
----------

The transmit buffer holds ``TX_REGION_ROWS`` rows per VC and the receive buffer
``RX_REGION_ROWS``. A row holds ``LANES`` words and a sideband. Each word and
the sideband is stored as its own SECDED codeword, words from the lowest bit
of the row upwards and the sideband above them.

.. list-table::
   :header-rows: 1

   * - Buffer
     - Word codeword
     - Sideband fields, from bit 0
   * - transmit
     - 32-bit word, 39 bits
     - last flag, valid bytes minus one, user error flag
   * - receive
     - 32-bit word with the packet toggle as bit 32, 40 bits
     - last flag, valid bytes, error flag, packet toggle

The packet toggle flips at every packet of a VC, so two rows with different
toggles belong to different packets.

SECDED is an extended Hamming code over each codeword's data bits.
Hamming positions 1 to N hold check bits at the powers of two and data bits in
ascending order elsewhere. The check bit at position 2^i is the even parity of
the data positions whose index has bit i set. Bit 0 of the stored code is the
even parity of positions 1 to N. A single-bit error is corrected. A double-bit
error is uncorrectable. Rows are checked as they are read. A row counts once in
EDAC_CORRECT when one or more of its codewords was corrected and none is
uncorrectable, and once in EDAC_FAIL when any of its codewords is
uncorrectable. Corrected data is delivered intact. The receive buffer reads the
rows it discards in a flush and counts them, while the transmit buffer frees
the rows it discards without reading them.

An uncorrectable row in the receive buffer ends the packet with an error end
beat in its place and discards the rest of the packet, row by row, until the
toggle changes. The discard goes on while the user stalls, it works when the
damaged row was the packet's last, and every discarded row is freed. A row
takes its toggle from the sideband when the sideband decodes, and otherwise
from the lowest word that decodes. The rules for a row with an uncorrectable
sideband follow from this:

- its last flag and byte count are lost, so it ends its packet with an error
  end beat and the discard starts, even when it was the packet's last row. The
  next packet's first row then has the other toggle and ends the discard at
  once, so that packet is delivered whole.
- a row met by a discard whose toggle differs from the discarded packet's ends
  the discard, and is then read as the first row of the next packet, so a
  damaged first row ends that packet with an error end beat of its own.
- a row with no codeword that decodes has no toggle and is taken as part of
  the packet being discarded.

An uncorrectable row in the transmit buffer is sent as read and its frame ends
with EEP right after it. The rest of the packet is discarded from the transmit
buffer and its rows are freed. Packet ends in the transmit buffer are also kept
outside the RAM, so the discard stops at the right row even when the damaged
row was the packet's last.

A transmit port accepts a beat when its buffer has a free row. A receive port
presents beats in order, and a stalled port holds up no other VC.

A reset of the link domain reaches the user side of a buffer through a
synchronizer, so its ports close within four user clock cycles after the link
domain enters reset. A beat taken or presented in those cycles is part of the
traffic cut by the reset, as described under Resets.

Broadcast channel
-----------------

A broadcast message is sent as a broadcast frame, numbered and retried like
data, and needs no credit. The transmit FIFO holds 4 messages. Received
messages enter a receive FIFO of 4 messages. A message that arrives while the
receive FIFO is full or closed (below) is dropped and counts once in
BCAST_DROP.

Each FIFO crosses between the two clock domains. A reset of either domain
empties both FIFOs, whatever the other domain does, and the two resets need
not overlap. The messages a FIFO held are discarded and not counted. A message
that the link has already taken is no longer in the FIFO, so a reset of the
user domain alone does not stop it.

A FIFO is closed while either domain is in reset and until both of its sides
have re-based their pointers by a handshake after the later reset ends. A
closed transmit FIFO holds ``o_bc_tx_ready`` low and offers nothing to the
link. A closed receive FIFO holds ``o_bc_rx_valid`` low and drops what the link
delivers. The side that is not in reset closes within six cycles of its own
clock after the other domain enters reset, and a message accepted at its port
in that time is discarded with the rest. The ports open again within 40 user
clock cycles after the later reset ends. A message held on ``i_bc_tx_valid``
from the first cycle after a reset is accepted in the first cycle in which
``o_bc_tx_ready`` is high again.

Lane sets
---------

Each lane has a role (active, hot spare, cold spare, off) and a direction
(both, outbound only, inbound only). The direction applies to active lanes
only. Hot spares always run in both directions, so that they stay deskewed, and
the direction of a lane that is not active is ignored and read as both. A
table holds the roles and directions of every lane and one ALIGN interval,
which applies to both directions of the link. The table in force is agreed
with the far end by LSET.

A request is the LSET word with a new tag, then the roles, directions and
interval words, and it is repeated every 64 cycles until it is answered. An
accept or a refusal is sent in the same four words, the LSET word with the
request's tag followed by the roles, directions and interval words of the
answering end's table in force. The receiver of an answer does not check the
table words, but takes no answer without them. The far end accepts a manual request if every lane that it must receive on is up
and deskewed, and refuses it otherwise. It answers a repeated tag again with
the same answer until the far end's link domain resets. The table in a request
is written from the sender's side, and the receiver applies its mirror image (a
lane outbound at one end is inbound at the other).

An automatic request is refused only when it loses a collision (below), never
because of its lanes. One that takes an active lane out of
the set, such as a failed lane replaced by a hot spare, is accepted at once. One
that takes no active lane out and makes active a lane that the far end receives
on but has not yet deskewed (a lane that rejoins, or a one-way lane restored
after a failed warm-up) is held. The far end sends no answer to it and judges
each repeat afresh, and it accepts the first copy that arrives once every such
lane is up and deskewed there. Its link therefore stays up through the switch.
A held request is also accepted at its next copy once the far end has an active
lane down, or once 2,343 cycles have passed since its first held copy, so that
failure handling never waits behind a lane that does not deskew. Two automatic
requests accepted together by rule 5 below are never held.

On accept, each end switches its transmitter at its next ALIGN rows, sent at
once unless the frame limit changes (below), and its receiver at the far end's
ALIGN rows that carry the new map. A
lane that joins the set is powered up at the switch. A lane that leaves the
set is powered down, a direction that is no longer used goes quiet, and a
quiet direction of a lane that was active wakes, only after this end has sent
its own switching ALIGN rows and the far end's ALIGN rows name the new set,
which shows that the far end has switched too. The map alone does not show it.

When the new table changes this end's frame limit and the link is up at the
accept, the transmitter takes no new frame from the accept until its
switching ALIGN pair has been sent. The switching ALIGN rows wait until the
retry layer has had no frame row queued for ``2**ceil(log2(2 * LANES + 4)) +
LANES + 4`` cycles, which is long enough for the multi-lane transmitter to send
what it holds. The frames taken before the accept thus leave on the old map.
The wait is the time to send the rest of one frame and up to eight lane rows
at the old map's rate, plus the control words sent meanwhile and that drain
time. ALIGN rows sent during the wait carry the old map and tag. A switch that keeps the frame limit, such as a hot spare
taking over, is never held.

When the link is down at the accept (LINK_STATUS link up clear), or goes down
during the wait, nothing can leave on the old map, so the transmitter switches
at once. The link goes down, for example, when a lane fails, and also when a
held automatic request is accepted before its lane is deskewed (after a
failure or the bound of the hold). A
frame taken while the link was still up and queued since then follows the
switching ALIGN rows with the limit it was taken with, as a replay does. Such frames leave before
any frame taken after the switch, which takes the new limit.

Each end's transmitter sends its ALIGN pairs at the interval of the table
whose tag they carry, from its own switch to that table on (see Striping).
Its receiver expects the far end's pairs at the interval of the table that
their tag names. This end knows that table, because the far end's ALIGN rows
can only name the table in force or one that this end has requested or
accepted.

ALIGN words name the lane set in force by the low four bits of the tag of
the request that set it up. A new request takes the next tag after this end's
last request, after 0 following a reset of the link domain of either end,
whose low four bits differ from those of the set in force. After such a reset,
both ends hold the table of the reset LANE_CFG and the reset ALIGN interval
of 64 rows under tag 0. An end
sends no request of its own until the far end's ALIGN rows name the set it has
committed, so an answer still in flight can't be overtaken by a new request,
and older ALIGN rows can't be taken for the new set.

A request that meets a request from the far end is settled by these rules, in
order, and both ends reach the same outcome:

1. An automatic request beats a manual one.
2. Between two requests of the same kind, the master's request wins when the
   master bits differ.
3. When the master bits are equal (both are 0 after reset), the request with
   the lower table wins. Tables are compared as one unsigned number, the roles
   field of the request above its directions field and the directions above
   its interval, each as sent, with lane 0 in the low bits and the directions
   of lanes that are not active read as both.
4. With equal tables as sent, the request with the lower tag wins.
5. Two automatic requests with equal tables and tags that name the same table
   (after the mirror image) are both accepted. Both ends then commit that
   table under that tag. Any other full tie is refused at both ends.

The losing request is refused, and the end whose request lost drops it as
refused. An automatic request is built from the table in force, interval
included, which both ends hold. Two automatic requests made for one failure
therefore name the same table, and whichever wins, both ends commit it. Two made for different
failures differ in their roles and have one winner. A link needs no master
bit to recover from lane failures. Set the master bit at one end if one end's
manual commits must win over the other's, because two manual requests that
tie in full are both refused.

When an automatic request that takes an active lane out of the set wins over
a manual request of the far end, or over an automatic request that names the
same table (after the mirror image), the winning end commits its own request
at once, as if it had been accepted, and refuses the other. The winning
request beats the far end's own request there too (by rule 1 against a manual
one), or meets none, and is accepted there at once because it takes an active
lane out, so both ends commit the table under the winner's tag. If the far end
has meanwhile replaced its manual request by an automatic request of its own,
the two automatic requests are settled by rules 2 to 5 at both ends alike, and
a winning far request replaces the early commit as below. A request that
only adds lanes waits for its accept as usual, because the far end may hold
it until the lanes are deskewed there. The winning end keeps its request pending, and repeats it, until
the far end accepts it, and such a pending request does not hold replays. A
refusal of it was decided against an older request of the far end, which
answers every copy of that tag alike, so the winning end sends the request
again under a new tag and commits it again when that is accepted. A later
request of the far end that wins at both ends replaces it as usual.
The rule saves the winning end a whole LSET round trip, which matters after a
loss of lock when the winner is the end that transmits on the failed lane (see
Targets).

Commits
~~~~~~~

Every COMMIT carries a whole table, the roles and directions of the LANE_CFG
registers and the ``ALIGN_INTERVAL`` of LINK_CFG, and every commit ends as
done or refused in COMMIT_STATUS. Nothing that you commit is
dropped. A commit is carried out on the link side in this order:

1. It waits until no request of this end is pending, the far end's ALIGN rows
   name the set in force, no automatic request is due and no automatic request
   of the far end has been held here for less than 2,343 cycles. A commit that
   reaches the link side while an earlier one is still being carried out waits
   behind it.
2. A table equal to the one in force, interval included, completes as done
   at once.
3. The warm-up set is every lane that is cold spare or off in force and active
   or hot spare in the table, and every lane that is active and one-way in
   force and whose committed entry needs its quiet direction (a hot spare,
   both directions, or the other direction).
4. The commit is refused, and no request is sent, if the table leaves this end
   no active lane to send on or none to receive on, or if a lane outside the
   warm-up set that is active and received at this end is not up and
   deskewed.
5. With an empty warm-up set a request with the table is sent. Its accept
   completes the commit as done and a refusal as refused.
6. Otherwise a warm-up request is sent first. Its table is the one in force
   with every lane of the warm-up set made a hot spare, interval included,
   and its LSET word has the warm-up bit, so that neither end takes its
   active set as the committed size. A refusal, or a
   warm-up table that leaves no active lane in a direction, completes the
   commit as refused with nothing changed. After the accept the lanes of the
   warm-up set initialize in both directions as hot spares while traffic stays
   on the active set in force.
7. Once every lane of the warm-up set is up and deskewed at this end and the
   far end's ALIGN rows name the warm-up table, this end sends two more ALIGN
   pairs, so that the far end has deskewed the lanes too, and then a request
   with the committed table. The lanes it makes active and received at this
   end must then be up and deskewed, or the commit is refused as in step 8.
   Its accept completes the commit as done.
8. If the lanes are not all up and deskewed within 2,343 cycles (30 us) of the
   warm-up accept, or the request with the committed table is refused, the
   commit completes as refused. The lanes of the warm-up set then return to
   their roles and directions from before the commit by an automatic request,
   which the far end must accept.

Promoting a cold spare, and turning a lane to one direction or back, is thus
one commit. A commit with no warm-up completes about one LSET round trip after
step 1 (about 120 cycles with a 40-cycle channel). A warm-up adds the lane
initialization and two ALIGN intervals.

A reset of the far end's link domain completes the commit being carried out
as refused, whatever step it has reached, because the far end has forgotten
its request. A commit waiting behind it is then carried out against the
table of the reset LANE_CFG, so it is refused at step 4 while the lanes are
still coming up.

The management unit takes a new COMMIT only after the previous one is
answered, so a second commit can reach the link side early only when the user
domain is reset in the middle of a commit. The earlier commit is then still
carried out, but its answer is not shown, because COMMIT_STATUS was reset with
the user domain. The later commit shows its own answer. Of several commits that
wait behind one in progress, only the newest is carried out.

Failure handling
~~~~~~~~~~~~~~~~

While an active lane is down and no automatic request of this end is
pending, the end that sees it sends an automatic request that replaces the
lane with the lowest hot spare that is up and deskewed at that end, which
takes over the failed lane's direction, or drops it when there is none.
The failed lane becomes a hot spare. The far end accepts such a request at
once. After a link reset of either end, and at power-up, a lane that has not
been ACTIVE since then is down in this sense only once 2,343 cycles (30 us)
have passed since the first lane of this end reached ACTIVE. The lanes of a
starting link are therefore not dropped one by one, and a lane of the active
set that does not come up within that time is replaced or dropped as above,
so the link comes up on the lanes that work without a commit.

A manual request of this end that is still pending (a commit waiting for its
answer) does not hold the failure request back. The automatic request
replaces it, an answer to the manual request's tag is then ignored, and the
commit completes as refused, as after a lost collision. A far end that had
already accepted the manual request keeps the committed size of its table, so
the two ends can hold different committed sizes until the next manual commit.
Their tables agree, and the end with the larger size later rejoins a hot spare
that the other end accepts.

A lane that comes back becomes a hot spare, or rejoins the active set in both
directions when the set is below the committed size, which is the number of active lanes
in the last table agreed by a manual request without the warm-up bit. While a commit
warms up lanes, a lane is not rejoined, so that the warm-up set is not taken
over. The committing end rejoins no lane until its commit is done or refused,
and the far end rejoins none while the table in force is a warm-up table. The
request that rejoins a lane is held at the far end until the lane is deskewed
there (see Lane sets). A replay waits until a pending switch is done, unless
the pending request is this end's automatic request that takes no lane out of
the active set, because such a request can stay held at the far end while every
lane in use works. After an automatic switch the transmitter replays from A.

While the link is down (an active lane in the transmit direction is not up),
the transmitter sends no frame, ACK or FCT. It sends LSET rows and the first
NACK row due after the link went down, on the lanes of the map in force and
the hot spares that are up. The far end takes a NACK from any lane of its
receive set, as it takes LSET words. The NACK tells the far end the expected
number before the switch, so its replay after the switch starts with the
first frame lost and does not resend frames that have arrived. The hot spares
carry it when the map in force has no lane left, for example at one active
lane. Later NACKs wait until the link is up again,
because each frame that the failed lane damages starts a recovery of its own,
and every NACK with a new recovery number would restart the far end's replay
from the same frame.

An automatic request that would leave an end no active lane to send on is not
sent. The lane layer restarts the failed lane instead.

Resets
------

.. list-table::
   :header-rows: 1

   * - Reset
     - What the block does
   * - link domain alone
     - Lanes go quiet for ``QUIET_TIME`` and reinitialize with the link-reset
       flag. Sequence numbers, retry buffer and credit restart. Both buffers
       are emptied. A partly written transmit packet is dropped up to its
       ``tlast``. A partly delivered receive packet ends with an error end
       beat. Lost packets are counted as described under Lost packets.
       Statistics clear, and the link side uses the register reset values
       until the next commit.
   * - user domain alone
     - The link stays up. The receive buffers are emptied and their rows
       freed, and they stay empty until the user domain leaves reset. Whole
       packets in the transmit buffer are sent, and a partly written one ends
       with an EEP frame. Lost packets are counted as described under Lost
       packets. Registers return to their reset values, and the link keeps
       its committed configuration until the next commit. Statistics live in
       the link domain and keep their counts.
   * - far end link domain
     - Seen as the link-reset flag in INIT words. Sequence numbers, retry
       buffer and credit restart. A partly received packet ends with an
       error end beat. Whole packets waiting in the transmit buffer are sent
       after the link is back, and complete packets in the receive buffer are
       delivered. Lost packets are counted as described under Lost packets.
       The lane set returns to the table of the reset LANE_CFG and an ALIGN
       interval of 64 under tag 0, as the far end does, and forgets the far
       end's last request. A request
       of this end is dropped, and a commit being carried out completes as
       refused (see Commits). The lanes can bring the flag at different
       times. A flag that arrives while a lane of this end that receives is
       ACTIVE is ignored, and the others repeat the reset before any LSET
       word can move.

While either side of a buffer is in reset or being emptied after one, its AXI
ports neither accept nor present a transfer (``tready`` and ``tvalid`` low).
The table below gives the edges of a reset of one domain, counted from the
first rising edge E at which its reset input is sampled low and the first
rising edge R at which it is sampled high again.

.. list-table::
   :header-rows: 1

   * - Edge
     - Event
   * - E
     - The reset flop takes the low value. The logic is not yet in reset, and a
       transfer offered at the ports of the domain can still complete.
   * - E + 1 to R
     - The logic of the domain is reset. The user ports (``o_tx_tready``,
       ``o_rx_tvalid``, ``o_bc_tx_ready`` and ``o_bc_rx_valid``) are low in
       every cycle after E until the logic leaves reset, so no transfer
       completes at E + 1 or at any later edge of the reset.
   * - R + 1
     - The logic runs. The first APB setup phase may be sampled at this edge.

A transfer that completes at edge E is handled like every transfer that
completed before the reset. A transmit beat joins its packet in the transmit
buffer, where a whole packet is sent and a partly written one ends with an EEP
frame. A receive beat taken at E has been delivered. A broadcast message
accepted at E is in the transmit FIFO and is discarded with the rest of the
FIFO. An APB access must not be in progress at E + 1 or at any later edge of
the reset, because the registers that complete it are held in reset. A reset
of the link domain closes the user ports within the cycles given under VC
buffers and Broadcast channel, counted from its own edge E + 1. A reset never moves a crossing pointer by itself. The two sides
re-base their pointers together by a handshake while the ports are closed, and
the link side adds the discarded rows to the freed count. The first AXI
transfer can happen in the first cycle after the ports open again.

Lost packets
~~~~~~~~~~~~

Every packet that a reset loses counts once in DROP_TX_RESET at the end that
accepted it for sending, or once in DROP_RX_RESET at the end that was receiving
it, or at both ends where the rules below name it at both. A broadcast message
is never counted.

A transmit packet is safe from a link reset of either end once the frame that
ends it (EOP or EEP) is acknowledged. A frame is acknowledged when the
transmitter of this end has moved A past it, by an ACK or by a NACK that names
a later frame. An ACK whose row had reached every lane of the receive set at
the PHY port 24 link cycles or more before the reset is taken. One that
arrived later may or may not be. The far end can send an ACK in its last
cycles before its lanes go quiet, and that ACK is lost when the receiving
lanes lose signal before its row has been deskewed. Frames are acknowledged
in order, so a packet that spans several frames counts once however many of
its frames were acknowledged.

At a reset of the far end's link domain, the 24 cycles count back from the
first link cycle in which ``i_phy_rx_lol`` is asserted on a lane of this end's
receive set. From the cycle in which a lane loses lock this end takes no word
of that lane, so a row that misses it is damaged in that slot, while an ACK on
a lane still in lock can still be taken. One completed within the 24 cycles
before the first loss of lock may or may not be taken.

At a reset of this end's own link domain, every transmit packet accepted at a
port whose end frame is not acknowledged counts once in DROP_TX_RESET. This
covers every whole packet waiting in the buffer, a packet that was partly
sent, a packet whose end frame was sent but not acknowledged, a packet whose
last beat was accepted at its port but not yet written, and the packet still
open at its port, which is dropped up to its ``tlast``. A packet whose end
frame was sent but not acknowledged may still be delivered at the far end.

At a reset of this end's own link domain, every receive packet of which the
receiver had accepted and stored at least one frame, and whose last beat had
not been taken at its AXI port when the port closed, counts once in
DROP_RX_RESET. This covers complete packets emptied from the receive buffer, a
packet of which only the first frames had arrived, and the packet partly taken
at its port, which ends with an error end beat when the port opens again. The
receiver stores every accepted frame except those it drops as continuations
(see Packet state at the receiver), and every frame that an ACK sent by this
end covers has been stored. A frame accepted in the last cycles before the
reset may be stored or not.

At a reset of the far end's link domain a transmit packet counts once in
DROP_TX_RESET in either of two cases:

* Some of its rows had been taken for sending but not its last row. The rest
  of the packet is discarded from the transmit buffer.
* Its last row had been taken for sending, and its end frame is not
  acknowledged. Such a packet may or may not have been delivered at the far
  end.

The receiver ends the packet it was receiving with an error end beat, which
counts once in DROP_RX_RESET.

At a reset of this end's user domain, the packets on each transmit VC are sent
whole in order up to some packet, and the packets accepted after that one are
lost. Only the packet still open at the port and at most three packets
accepted just before the reset can be lost. A lost packet whose first rows had
been written to the transmit buffer is sent up to its last written row and
ends with an EEP frame, and the others are not sent at all. Each lost packet
counts once in DROP_TX_RESET.

At a reset of this end's user domain, every receive packet that the receive
buffer empties counts once in DROP_RX_RESET. These are the packets of which at
least one frame was stored and whose last beat had not been taken at the port
before the reset, and every packet with a frame stored while the buffer is kept
empty. The buffer is kept empty while the user domain is in reset and on each
VC until the first frame boundary after the reset ends, so a frame accepted
after the reset ends and before the port opens may be delivered or emptied.
The boundary is taken between the frames that have reached the buffer. A frame
reaches it with its commit, a few cycles after the receiver takes it, so a
frame still being received there or taken and not yet committed is dropped. A
first frame dropped this way counts its packet here too. A packet whose first
frames were emptied counts once here, and each of its later frames counts in
DROP_CONTINUATION.

A packet that the receiver has ended with an error end beat of its own, at a
reset of the far end's link domain or at a first frame, is counted once in
DROP_RX_RESET when the receiver ends it. It is not counted again when a reset
of either domain empties the buffer before that beat is taken.

A packet that the receive buffer has ended with an error end beat at an
uncorrectable row is counted by that row in EDAC_FAIL and never in
DROP_RX_RESET, even when a reset of either domain empties the buffer before
the error end beat is taken. A packet with both an uncorrectable row and an
error end of the receiver counts once in EDAC_FAIL and once in DROP_RX_RESET.
The receive buffer cannot recognize such a packet in two cases: a reset
empties the buffer after the uncorrectable row was read and before the
discard has reached the receiver's error end row, or the sideband of that
error end row is itself uncorrectable. For each such packet, the reset in the
first case, or in the second the next reset that empties the VC, counts one
packet fewer on that VC than these rules give, and never fewer than zero.

The counts of a reset are made on the link side after the reset ends, while
the buffers re-base, so the statistics clear of a reset of the own link domain
does not remove them. Each buffer makes them at one packet per VC and link
cycle, at the latest from the cycle in which its link side settles after the
reset, which comes before its ports open again. The last count of a VC
therefore comes no later than N link cycles after the ports of its buffer
open, where N is the number of packets that the buffer counts on that VC for
the reset. At a reset of the link domain alone, N is at most
``RX_REGION_ROWS`` in the receive buffer (1,024 at ``LANES`` 1 with
``RX_FRAMES`` 16).

A second reset of the link domain can begin before the counts of the first
are all made, whether the ports have opened again or not. Each buffer keeps
the counts not yet made through the second reset and makes them after it,
together with those of the second reset, so every packet lost to either reset
counts once. The counts of the first reset that were made before the second
began are cleared with the other statistics. After the second reset,
DROP_TX_RESET and DROP_RX_RESET therefore reach the packets lost to the
second reset plus those of the first not yet counted when the second began,
and the carried counts of a VC add to its N. A receive packet that the first
reset cut at its port counts at the first reset only,
and its error end beat is presented once the ports open after the second.
Counts of a reset of the user domain are kept the same way through a reset of
the link domain that begins after the ports have opened again, and are lost
if it begins before then. Counts of a reset of the link domain are kept
through a reset of the user domain whose edge E comes at the third user clock
edge after the link domain's edge R or later, whether the ports have opened
again or not.

Where the resets of the two domains overlap, the buffers are emptied as for a
reset of the link domain, and each packet lost is counted once at most, so
some may not be counted. A reset of the user domain that begins during a reset
of the link domain, or whose edge E comes at or before the second user clock
edge after the link domain's edge R, overlaps it.

Registers
---------

Registers in the user domain answer with no wait state. Registers marked link
are read and written through a crossing to the link domain and take a few wait
states. If the link domain does not answer within 64 wait states (it is in reset)
the access completes with ``pslverr`` set on the next cycle and reads zero.

``o_apb_pready``, ``o_apb_prdata`` and ``o_apb_pslverr`` are driven from flops,
so no path runs from an APB input to an APB output. The address of a
user-domain register is decoded in the setup phase into registered selects,
and its write data is registered there too. The access completes in the first
access cycle, which takes its write enable and read select from those flops. A
read returns the value that the register holds in that access cycle, and a
write takes effect at the end of it. The block relies on every setup phase
being followed by its access phase with the same address, direction and data,
as APB4 requires. A link register completes in the cycle after the link
domain's answer reaches the user domain.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4C44_4701
     - identifier
   * - 0x004
     - BUILD
     - RO
     - build
     - [3:0] LANES, [7:4] VCS, [12:8] RX_FRAMES, [19:16] TX_FRAMES,
       [30:24] FRAME_WORDS
   * - 0x008
     - LINK_CFG
     - RW
     - 0x0000_4000
     - [0] master, [15:8] ALIGN_INTERVAL (rows, 40 to 255). A value below
       40 is stored and read back as 40. A commit requests it from the far
       end with the lane table (see Commits).
   * - 0x00C
     - COMMIT
     - WO
     - 
     - write 1 to [0] to commit every RW register of 0x008 to 0x0FF
   * - 0x010
     - COMMIT_STATUS
     - RO
     - 0
     - [1:0] 0 none, 1 pending, 2 done, 3 refused
   * - 0x014
     - IRQ_STATUS
     - W1C
     - 0
     - [0] commit done, [1] commit refused, [2] lane disconnect, [3] link up,
       [4] link down, [5] EDAC failure, [6] babbling isolation, [7] broadcast
       drop
   * - 0x018
     - IRQ_ENABLE
     - RW
     - 0
     - enables for IRQ_STATUS bits
   * - 0x01C
     - ERROR_CFG
     - RW
     - 0x0008_4000
     - [15:0] ERROR_WINDOW (cycles), [23:16] ERROR_THRESHOLD
   * - 0x020
     - QUIET_CFG
     - RW
     - 128
     - [11:0] QUIET_TIME (cycles)
   * - 0x024
     - ACK_CFG
     - RW
     - 0x0200_0008
     - [7:0] ACK_GAP, [27:16] ACK_TIMEOUT (cycles)
   * - 0x028
     - NACK_CFG
     - RW
     - 0x0100_0020
     - [7:0] NACK_REPEAT, [27:16] RECOVERY_TIMEOUT (cycles)
   * - 0x02C
     - FCT_CFG
     - RW
     - 256
     - [11:0] FCT_REFRESH (cycles)
   * - 0x030
     - SLOT_CFG
     - RW
     - 64
     - [11:0] SLOT_PERIOD (cycles)
   * - 0x034
     - BCAST_CFG
     - RW
     - 0x0000_0010
     - [7:0] broadcast RESERVATION, [31:16] broadcast THRESHOLD
   * - 0x040 + 4l
     - LANE_CFG[l]
     - RW
     - 0 for l < LANES, 0x3 otherwise
     - [1:0] role, [3:2] direction, [4] standby
   * - 0x080 + 16v
     - VC_CFG[v]
     - RW
     - 0x0000_4000
     - [2:0] PRIORITY, [15:8] RESERVATION
   * - 0x084 + 16v
     - VC_THRESHOLD[v]
     - RW
     - 0
     - [15:0] THRESHOLD (words)
   * - 0x088 + 16v
     - VC_SLOTS_LO[v]
     - RW
     - 0xFFFF_FFFF
     - slot mask, slots 0 to 31
   * - 0x08C + 16v
     - VC_SLOTS_HI[v]
     - RW
     - 0xFFFF_FFFF
     - slot mask, slots 32 to 63
   * - 0x100
     - LINK_STATUS
     - RO, link
     - TX map of the reset table in [15:8], 0 elsewhere
     - [7:0] lanes ACTIVE, [15:8] TX map, [23:16] RX map, [24] link up
   * - 0x104
     - LANE_STATE
     - RO, link
     - 0
     - three bits per lane, lane 0 in [2:0]: 0 OFF, 1 STANDBY, 2 INIT1,
       3 INIT2, 4 INIT3, 5 ACTIVE, 6 QUIET
   * - 0x108
     - ISOLATION
     - W1C, link
     - 0
     - [7:0] VC isolated, [8] broadcast isolated
   * - 0x10C
     - LANE_TABLE
     - RO, link
     - table of the reset LANE_CFG
     - four bits per lane, lane l in [4l+3:4l]: [1:0] role, [3:2] direction
       of the table in force at this end, coded as in LANE_CFG. The direction
       of a lane that is not active reads as both. Lanes at or above
       ``LANES`` read 0x3.
   * - 0x110
     - LANE_INTERVAL
     - RO, link
     - 64
     - [7:0] ALIGN_INTERVAL of the table in force at this end (rows)
   * - 0x180 + 4l
     - RX_ERROR[l]
     - RC, link
     - 0
     - lane error cycles of lane l
   * - 0x1A0 + 4l
     - LANE_DISCONNECT[l]
     - RC, link
     - 0
     - disconnects of lane l
   * - 0x1C0
     - RETRY
     - RC, link
     - 0
     - replays
   * - 0x1C4
     - CRC8_ERR
     - RC, link
     - 0
     - control words and SOF words with a bad CRC-8
   * - 0x1C8
     - CRC16_ERR
     - RC, link
     - 0
     - frames with a bad CRC-16
   * - 0x1CC
     - EDAC_CORRECT
     - RC, link
     - 0
     - corrected rows, all buffers
   * - 0x1D0
     - EDAC_FAIL
     - RC, link
     - 0
     - uncorrectable rows, all buffers
   * - 0x1D4
     - DROP_TX_RESET
     - RC, link
     - 0
     - transmit packets dropped by a reset
   * - 0x1D8
     - DROP_RX_RESET
     - RC, link
     - 0
     - receive packets emptied or ended with an error end by a reset, or ended
       by a first frame
   * - 0x1DC
     - DROP_CONTINUATION
     - RC, link
     - 0
     - continuation frames dropped
   * - 0x1E0
     - BCAST_DROP
     - RC, link
     - 0
     - broadcast messages dropped at a full receive FIFO
   * - 0x1E4
     - BABBLE
     - RC, link
     - 0
     - isolations of a VC or the broadcast channel

RW registers at 0x008 to 0x0FF other than IRQ_ENABLE are shadows. Writing them
changes nothing until a commit. IRQ_ENABLE takes effect at once. A commit
written while the link domain is in reset completes as refused. A commit that
is refused by the far end leaves the lane roles, directions and ALIGN
interval as they were, and every other setting of the commit is applied.
Every setting of a commit other than the lane roles, directions and ALIGN
interval acts from the cycle in which the commit reaches the link side,
before the far end answers and whatever it answers. RC counters are 32-bit,
saturate at 0xFFFF_FFFF and clear when written with any value. A counter event in the same link cycle as the clear is
counted after it.

The default LANE_CFG makes every lane of the build active, bidirectional and
started, so a link comes up without software.

LANE_CFG and the ``ALIGN_INTERVAL`` field of LINK_CFG hold the table you last
wrote, not the table in force. A request from the far end and failure
handling change the table in force, which LANE_TABLE and LANE_INTERVAL show,
and leave LANE_CFG and LINK_CFG as they were. Because every commit carries
the whole table, copy the role and direction fields of LANE_TABLE into
LANE_CFG and LANE_INTERVAL into ``ALIGN_INTERVAL`` before you commit other
settings at that end, or the commit requests your older table again.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - COMMIT written while a commit is pending
     - ignored, and the pending commit completes
   * - shadow register written while a commit is pending
     - allowed. The pending commit carries the values captured at its COMMIT
       write.
   * - counter cleared in the cycle of an event
     - the counter reads 1 afterwards
   * - IRQ_STATUS bit cleared in the cycle of a new event
     - the bit stays set
   * - ISOLATION cleared in the cycle of a new isolation
     - the VC stays isolated
   * - ACK and NACK in the same lane row
     - the ACK is applied first, then the NACK
   * - two ACKs, NACKs or FCTs of one VC in the same lane row
     - only the one in the highest slot is used
   * - beats on several transmit ports in one cycle
     - the order between VCs is free
   * - frames of different VCs and broadcast
     - the order between channels is free. Within one VC, and within the
       broadcast channel, the order is kept.
   * - LSET requests from both ends
     - settled by the automatic bit, the master bit, the tables and the tags
       (see Lane sets)
   * - commit reaching the link side while an earlier commit is carried out
     - carried out after it (see Commits). COMMIT_STATUS shows the answer of
       the later commit only.
   * - active lane fails while a commit is waiting or warming up
     - the automatic request goes first, and the commit goes on against the
       table that it leaves
   * - active lane fails while the request of a commit is pending
     - the automatic request replaces the commit's request, and the commit
       completes as refused
   * - far end resets its link domain while a commit is carried out
     - the commit completes as refused, and both ends return to the table of
       the reset LANE_CFG (see Resets)
   * - automatic request that takes a lane out meets a manual request of the
       far end
     - the automatic request wins at both ends, and its sender commits it at
       once (see Lane sets)

Error outcomes
--------------

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - lane error inside a frame
     - RX_ERROR, NACK, replay, nothing lost
   * - bad SOF CRC-8, bad CRC-16, sequence gap, frame structure error
     - CRC8_ERR or CRC16_ERR where stated, NACK, replay, nothing lost
   * - duplicate frame
     - dropped, acknowledged again
   * - control word with a bad CRC-8
     - dropped, CRC8_ERR. A lost ACK or FCT is repaired by the next one and a
       lost NACK by its repeat.
   * - error count above threshold, loss of lock, stuck lane
     - LANE_DISCONNECT, the lane reinitializes, nothing lost
   * - correctable SECDED error
     - corrected, EDAC_CORRECT
   * - uncorrectable error in the receive buffer
     - error end beat, rest of the packet discarded, EDAC_FAIL
   * - uncorrectable error in the transmit buffer or retry buffer
     - the frame ends with EEP, EDAC_FAIL
   * - link reset at either end
     - partly sent and partly received packets end in error and are counted
   * - broadcast receive FIFO full
     - message dropped, BCAST_DROP

Every packet accepted at a transmit port is delivered exactly once, in order,
on its VC, or ends with an error end and a counted cause.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Measured from
     - Measured to
     - Limit
   * - payload rate, 4 lanes, one backlogged VC of 256-byte packets
     - long run
     - RX AXI port
     - 90% of 10 Gbit/s
   * - recovery from a single-word error or a burst of 2 to 4 words, 40-cycle
       channel
     - damaged word at the receiving PHY port
     - first resent beat at the RX AXI port
     - 234 link cycles (3 us)
   * - hot-spare takeover after a lane failure
     - failure at the PHY port
     - first new beat at the RX AXI port
     - 312 link cycles (4 us)
   * - single-lane reinitialization
     - disconnect
     - lane ACTIVE again
     - 2,343 link cycles (30 us)
   * - live lane-set or reservation change
     - longest gap in delivery of a backlogged VC, less the longest gap that
       the same traffic has without the change
     - 
     - 156 link cycles (2 us)

Takeover budget
~~~~~~~~~~~~~~~

The budget below splits the hot-spare takeover into stages, for a link with a
40-cycle channel, 16 words of skew and traffic in both directions. R is the
end whose receiver sees the failure and S the end that transmits on the failed
lane. K is the number of lanes active in S's transmit direction after the
takeover, and ``FRAME_ROWS_K`` is ``ceil((L + 2) / K)`` for the frame limit L
at K lanes (22 at ``LANES`` 4 with one hot spare, 34 at ``LANES`` 2). The
stages are the same for every ``ALIGN_INTERVAL`` from 40 to 255, and the aim
is 280 link cycles so that channel and traffic variation stay inside the
312-cycle limit.

.. list-table::
   :header-rows: 1

   * - Stage
     - Loss of lock
     - Stuck lane
     - Far end quiet
   * - failure at R's PHY port to the lane disconnect at R
     - 4
     - 19, whatever the word
     - loss of signal in the PHY (64 at most, see PHY interface), then 4
   * - automatic request sent by R (four LSET rows at R's PHY port)
     - 8
     - 8
     - 8
   * - request to S: channel, skew, deskew, LSET decode
     - 70
     - 70
     - 70
   * - S commits it (accept, or win with the same table) and sends its
       switching ALIGN pair
     - 4
     - 4
     - 4
   * - replay from E (known at S from R's NACK), first SOF at S's PHY port
     - 12
     - 12
     - 12
   * - replay rows to R: channel, skew, deskew
     - 64
     - 64
     - 64
   * - first replayed frame, with up to two ALIGN pairs inside it
     - ``FRAME_ROWS_K + 4``
     - ``FRAME_ROWS_K + 4``
     - ``FRAME_ROWS_K + 4``
   * - CRC-16 check, receive buffer, clock crossing, first beat at R's RX AXI
       port
     - 30
     - 30
     - 30
   * - total at ``LANES`` 4, K 3
     - 218
     - 233
     - 282
   * - total at ``LANES`` 2, K 1
     - 230
     - 245
     - 294

Two totals are above the aim of 280 cycles: a far end that goes quiet, at K 3
and at K 1, with the full 64 cycles of loss of signal. They keep 18 cycles or
more inside the limit.

Three rules keep the middle stages to one crossing of the channel each way.
R sends NACK rows while its link is down, on its hot spares too, so S knows E
before it switches and its replay starts with the first frame lost (see
Failure handling). S commits at once whether it accepts R's request or wins a
collision with its own request, against a request for the same failure or a
manual request (see Lane sets). A pending manual request does not hold back
the failure request of its end. Without the last two rules a master bit at S,
or a failure during a commit, made S wait for R's accept of S's own request, a
whole LSET round trip more.

A stuck lane is found by its run of 16 equal words on every word kind, IDLE
and data included, so the stuck-lane column holds for every
``ALIGN_INTERVAL`` and with no traffic on the lane.
