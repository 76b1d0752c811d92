Protocol models
===============

The retry protocol is model-checked in Murphi with rumur before its RTL is written. The model in ``model/retry.m`` works at the level of messages. One transmitter sends numbered frames to one receiver over a forward channel, and the receiver answers with ACK and NACK over a reverse channel. Each channel holds a bounded number of messages, delivers them in order, and can lose or damage any of them at any time. Every timer is a rule that may fire at any moment while its condition holds, so the model covers every timing, including timers set shorter than the round trip.

You run every model with ``make model``, which calls ``model/run.sh``. The script generates each verifier into ``build/model/``, compiles it with ``cc -O2 -mcx16`` and runs it with a limit of five minutes. It fails if a model reports an error, leaves a cover point unreached or does not finish.

Retry model
-----------

The transmitter holds a retry slot per frame, indexed by sequence number modulo the window, and stalls when the window is full. It keeps a replay pointer between the oldest unacknowledged frame and the next new frame. New frames are sent only when the replay pointer has reached the next new frame. A frame is sent in two steps (start and finish), so a NACK can arrive while a frame is in progress. On an acted-on NACK the frame in progress is cut, and the receiver sees it as a damaged frame whose header is readable.

The receiver accepts only its expected number and checks the payload id against the next one it must deliver. Frames up to one window behind are duplicates, and other frames, damaged frames and garbled headers start a recovery. NACK and its repeats are one rule that may fire at any time during recovery. A recovery is restarted, with the next recovery number, when the awaited frame arrives damaged or when the recovery timeout fires.

A link reset clears both ends, restarts the sequence and recovery numbers at zero and empties both channels. Frames that were still in the window are lost, as the specification allows for a link reset, so the receiver's next payload id is set to the first one the transmitter has not taken.

The model sizes are given below. They are the smallest at which two messages of each kind can be in flight at once and the window can fill.

============================  ==============  =================
quantity                      link            model
============================  ==============  =================
retry window and slots        16              2
sequence number modulus       64              8
duplicate range               16 behind       2 behind
recovery number               4 bits          modulo 4
messages in flight            line rate       2 per direction
payload ids (checker only)    none            modulo 16
link resets                   any number      1
============================  ==============  =================

The ratio of sequence modulus to window is kept at four. The recovery number is reduced to modulo 4, because with 16 values the run takes about ten minutes and 74 million states. Aliasing of the recovery number is still reached in the model, after four recoveries whose NACKs were all lost, so the reduction changes only how many lost recoveries an alias needs. The payload id runs modulo 16, twice the sequence modulus, so that a frame accepted through sequence aliasing would be caught.

To keep the state space small, sequence numbers, payload ids and recovery numbers are rotated after every rule so that the oldest unacknowledged frame, the receiver's next payload and the receiver's recovery number are zero. The protocol compares only differences, so the reduction is exact. Set ``NORMALIZE`` to false to read a trace with absolute numbers, at the cost of a much longer run.

Properties
----------

===================================================  ============================================
property                                             form
===================================================  ============================================
frames delivered in order, each exactly once         assertion at delivery (payload id)
a new frame never overwrites an unacknowledged slot  assertion at the slot write
a replay reads only a held slot of its own frame     assertion at the slot read
an ACK lies in the window                            assertion, an ACK outside it is an error
a fresh NACK lies in the window                      invariant (the transmitter drops it anyway)
window within the retry buffer                       invariant
replay pointer and receiver number in the window     invariant
no state without a move                              deadlock check (stuttering)
every frame acknowledged once faults stop            liveness
===================================================  ============================================

The liveness property says that from every reachable state a state can be reached in which faults have stopped, every frame is acknowledged, the forward channel is empty and the receiver is not in recovery. A rule that stops faults may fire once at any point. After it no message is lost or damaged and no link reset occurs. Because rumur checks that the goal stays reachable, and not that every schedule reaches it, the property holds under a fair scheduler. It says nothing about how long recovery takes. The recovery time targets are measured in simulation.

The cover points check that the model reaches a stale NACK at the transmitter, a full window and a recovery number equal to the last one the transmitter received.

Decisions
---------

The model fixes these rules. The specification must state them and the RTL must follow them.

* A NACK that is acted on also acknowledges every frame before its sequence number. The receiver only names its expected number, so those frames have been delivered.
* An ACK that passes the replay pointer moves the pointer to the ACK's number. A replay never reads a released slot.
* An ACK outside the window ``[oldest unacknowledged .. next to send]`` is an error. It can't occur, because ACKs and NACKs carry the receiver's expected number, which never moves backwards between link resets.
* A NACK outside the window is dropped, as the specification says. The model shows that a NACK with a new recovery number is never outside the window, so the RTL can assert this.
* The transmitter records the recovery number of every NACK it receives, whether it acts on it or not. After a link reset both ends start at zero, and the first recovery uses number one.
* During recovery the receiver drops every frame except the awaited one without an answer. This is the stricter reading of the specification, and the two cases under Findings that stall depend on it. If the receiver acknowledges duplicates during recovery as well, both stalls disappear: copies of the model with that rule pass with the NACK release removed, and with the restart and the recovery timeout removed. You can choose either rule, but the RTL and the specification must agree. Only a damaged frame whose readable header names the expected number restarts recovery. A frame with a garbled header is dropped, and the recovery timeout covers that case. The RTL also starts a new recovery on a damaged SOF during recovery, as the specification says. That extra trigger only adds NACKs with new numbers, and it is not in the model.
* A cut frame (abandoned by the transmitter on a NACK) is treated as a damaged frame. The ACK timeout replays from the oldest frame at the next frame boundary and cuts nothing.

Findings
--------

Each case below was found by running a copy of the model with one rule removed or changed. It is a directed test for the RTL.

ACK during a replay
  The transmitter sends frame 0, and the ACK timeout starts a replay from frame 0. Frame 0 reaches the receiver, which answers ACK(1). The ACK releases slot 0, but the replay pointer still names frame 0, so the next replay reads a released slot. The pointer must move with the ACK.

NACK that does not acknowledge
  The transmitter sends frames 0 and 1, and the window is full. Both are delivered, but ACK(2) is lost. A damaged replay of frame 0 starts a recovery, and the receiver sends NACK(2). The transmitter points its replay at frame 2 but can't send it, because frames 0 and 1 are still unacknowledged. Its ACK timeout replays them, and the receiver drops them in recovery without an answer. No frame is ever delivered again. The NACK must acknowledge frames 0 and 1.

Recovery number alias with a full window
  The transmitter has received a NACK with recovery number r. The receiver then runs through as many recoveries as the number has values, and every NACK of them is lost. Its next recovery has number r again, so the transmitter drops every repeat as stale. With a full window and no ACK for the delivered frames, the link stalls, as in the case above. The recovery timeout gives a fresh number and ends the stall. With the recovery timeout and the restart on a damaged awaited frame both removed, the model fails its liveness property.

Missing ACK timeout
  When the last frames before an idle period are lost, no later frame shows the gap and the receiver has nothing to answer. Without the ACK timeout the model deadlocks.

Sequence modulus
  With a window of two, the model passes at a sequence modulus of 3, 4 and 8, because a frame in flight can't differ from the expected number by a multiple of the modulus. At a modulus of 2 the receiver's number leaves the transmitter's window. Note that a modulus below twice the window makes some gaps look like duplicates, which is safe but waits for the ACK timeout. The link keeps 64 against a window of 16.

Window of one more frame
  If the transmitter allows one frame more than it has slots, the new frame overwrites the oldest unacknowledged slot, and the ownership assertion fires.

What the model leaves out
-------------------------

* Timing. Timers fire at any moment, so the model can't show a recovery time or that a NACK is acted on before a timeout. The retry time targets are measured in simulation.
* Lanes, rows and the lane-set handshake. A damaged word is a damaged frame, and a replay held for a pending lane-set switch is not modelled.
* More than one virtual channel, credits, EEP frames and broadcast frames. Frames carry only a sequence number and a payload id.
* Control words other than ACK and NACK, and the rate limit of ACKs.
* A link reset that reaches the two ends at different times. The reset is one step at both ends and empties both channels.
* More than one link reset per run.
* The full window of 16 frames and the 4-bit recovery number, for the run time reasons above.

Results
-------

================  =========  ============  ======================
model             states     run time      result
================  =========  ============  ======================
``retry.m``       1,896,368  about 2 min   no error, covers hit
================  =========  ============  ======================

The figures were measured with ``model/run.sh`` (the ``make model`` target) on an 8-core host. The lane-set handshake has no model yet.
