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

Lane-set models
---------------

The file ``model/lane_set.m`` checks the LSET handshake between two ends with two lanes. Each end holds its committed table of roles, the committed active size, the TX map in force, the RX map from the far end's last ALIGN rows, and the power and lane-layer state of every lane. Each end can have one request of its own pending and keeps the tag and answer of the last request it received from the far end. A manual commit is carried out in steps, as in the specification: a warm-up request when the table powers a cold lane, the committed table once the lane is up, and an automatic request that puts the lane back when the warm-up fails.

The file holds eight models, chosen by the constants ``COMMITS``, ``REJOIN``, ``MASTER_AT_0``, ``FAIL_IN_COMMIT``, ``MAX_RESETS`` and ``DEAD_AT_START``, and ``model/run.sh`` generates each into ``build/model/`` with the cover points of the others removed.

* The commit model (``COMMITS`` true) starts with lane 1 a hot spare or a cold spare, and has one manual commit at either end and no lane failure.
* The failure model (``COMMITS`` false) starts with lane 1 a hot spare, and has one lane failure and one repair and no manual commit.
* The master failure model is the failure model with the master bit set at end 0 (``MASTER_AT_0`` true). There two automatic requests made for one failure have a winner whatever their tags, and the winner commits its own request at once and keeps it pending until the far end accepts it, sending it again under a new tag after a refusal. Its cover checks that this early commit is reached. The rule is in the failure model too, whose run does not check that it is reached. It applies only to a request that takes an active lane out, so the rejoin model does not reach it.
* The rejoin model (``COMMITS`` false, ``REJOIN`` true) starts as after lane 1 was dropped from a set of two: lane 1 is a hot spare that is down at both ends and the committed size is 2. Lane 1 comes up and rejoins, lane 0 may fail in both directions, nothing is repaired, and one row is in flight per direction. With two rows in flight, or with lane 1 failing as well, it did not finish within five minutes.

* The fail-in-commit model (``COMMITS`` false, ``FAIL_IN_COMMIT`` true) starts with lane 1 a hot spare and has one manual commit, then one lane failure at any moment, no repair, and one row in flight per direction. With two rows in flight it did not finish within five minutes. A failure request may replace the commit's pending manual request, and an automatic request that takes an active lane out and beats a manual request of the far end is committed at once. Its covers check that both are reached and the lanes settle. When the far end had already accepted the replaced request it keeps that table's committed size, so the invariant on tables compares sizes only in runs without a replacement.

* The two reset models (``MAX_RESETS`` 1) are the commit model and the failure model with one link reset of either end at any moment before faults stop. The resetting end's lanes go down at once, rows in flight to it are lost, and rows that it sent before can still arrive. The far end takes the link-reset flag once none of its lanes is up, and no lane comes up before it has. A lane that failed before the reset is sound again when the lanes come back, and no lane fails after the reset. Every lane then comes up within the start bound, so the bound does not pass in these models. Their covers check that the far end's reset meets a request of its own and a switch waiting for ALIGN rows, and in the commit model a commit in progress, each followed by settled lanes.

* The dead-start model (``COMMITS`` false, ``MAX_RESETS`` 1, ``DEAD_AT_START`` true) is the reset failure model in which the one failure comes only after the reset, in both directions on lane 0 before it comes up, with no repair and one row in flight per direction. Lane 0 is then a lane that stays dead through the reset. The start bound of an end is a rule that may fire at any moment after a lane of that end is up, after which an active lane that is not up is down. Its cover checks that the start bound passes with lane 0 not up and that the lanes settle with lane 0 a hot spare. With two rows in flight, or with the failure on either lane, the check did not finish within five minutes, and neither did the two reset models with the start bound added.

A single model with a lane failure during a commit from a cold spare, with a repair, or the failure model with the rejoin start added, did not finish its liveness check within five minutes (see What the lane-set models leave out).

Rows travel in one bounded channel per direction, two rows deep. A row is a request (tag, table, automatic bit, warm-up bit), an accept, a refuse or ALIGN (TX map and tag of the set in force). A row is sent on several lanes at once and arrives if one copy can cross. The copy is decided when the row is sent: the lane must be up at both ends and sound in that direction, and for LSET rows it must be active or hot at both ends. Any row in flight can be lost. Rows keep their order across lanes, because deskew releases every lane of the receive set together. A model with an independent channel per lane would not be valid for the RTL.

Lanes fail in one direction or in both, and a failed lane can be repaired. The lane layer is four rules: an end drops a lane when its receive direction fails or the far end goes quiet, a lane comes up at both ends once both have it powered and it is sound, and each end deskews a lane that is up on its own, in either order. Rows cross only on lanes that the receiving end has deskewed. Every rule may fire at any time, so every timing is covered, including an ALIGN row sent long after a commit.

The model sizes are given below.

============================  ==============  ======================================
quantity                      link            model
============================  ==============  ======================================
lanes                         1 to 8          2
roles                         4               3 (off behaves as cold)
directions                    3               both only
rows in flight                line rate       2 per direction, 1 in the rejoin, fail-in-commit and dead-start models
request tag                   8 bits          modulo 4, absolute
master bits                   either          equal (the reset value) at both ends, or
                                              set at end 0 in the master failure model
lane failures                 any number      1 in the failure, rejoin, fail-in-commit and dead-start models, none from a cold spare
repairs                       any number      1 in the failure model
manual commits                any number      1 in the commit and fail-in-commit models
link resets                   any number      1 in the reset and dead-start models, at either end
start tables                  any             lane 1 hot spare, cold in the commit model, down in the rejoin model
============================  ==============  ======================================

Tags are kept as absolute values modulo 4, because the collision rule compares the tags of the two ends. A new tag skips the value of the set in force, as in the RTL. The ALIGN row carries the tag of the set in force and nothing else, as in the RTL, and the set is named by that tag alone.

Lane-set rules
~~~~~~~~~~~~~~

A manual commit whose table makes a cold lane hot or active first sends a warm-up request, which is its table in force with those lanes made hot spares. After the accept, the commit waits until the lanes are up at its end and the far end's ALIGN rows name the set, and then sends the committed table. The warm-up bound is a rule that may fire at any moment while the commit waits. It refuses the commit, and an automatic request then returns the warm-up lanes to their roles before the commit. A warm-up request does not change the committed size at either end. A commit whose table needs no warm-up sends the table at once, and it is refused without a request when a lane that it makes active is not up and deskewed at its end.

A request starts with a new tag, and the request is repeated until an accept or refuse with its tag arrives. An answer with another tag is ignored. The receiver answers a repeated tag with its stored answer. For a new tag it first settles a collision with its own pending request. An automatic request beats a manual one. Between two of the same kind the lower table wins (the roles as a number, lane 1 high), then the lower tag. Two automatic requests with the same table and the same tag are both accepted. A losing request is refused, and an end whose own request loses drops it as refused. A manual request is then accepted if every lane that it makes active is up and deskewed at the receiver. An automatic request is then never refused. One that takes no active lane out and makes active a lane that is not deskewed at the receiver is held: the receiver records its tag, sends nothing, and judges the next copy again. It is accepted once the lane is deskewed there, once the receiver has an active lane down, or once the bound of the hold has passed, which is a rule that may fire at any moment. Any other automatic request is accepted at once.

On accept the receiver commits the table, and the requester commits it when the accept arrives. A commit powers every active and hot lane at once. The transmitter takes the new map at its next ALIGN rows. The receiver takes a map from every ALIGN row it receives.

A link reset returns the resetting end to the table of the reset LANE_CFG (both lanes active) under tag 0, with no request, no commit, no hold and no record of the far end's requests. The far end does the same when it takes the flag. A lane that has not been up since the last link reset of either end is not down for failure handling until the start bound of its end has passed.

While an active lane is down and no automatic request of its own is pending, the end that sees it sends an automatic request, which takes the place of a pending manual request. The failed lane becomes a hot spare, and the lowest hot spare that is up and deskewed at that end becomes active. When a hot lane is up and deskewed and the active set is below the committed size, an automatic request makes it active again, unless a commit of this end is in progress or the table in force is a warm-up table. Only a manual commit sets the committed size.

Properties
~~~~~~~~~~

====================================================  ==========================================
property                                              form
====================================================  ==========================================
data sent only on lanes powered at both ends          invariant on the TX map and power, except at an end whose link-reset flag is not yet taken
receive map only on lanes the receiver has powered    invariant, and assertion at ALIGN receipt
committed tables and sizes agree when nothing pends   invariant, except while a link-reset flag is not yet taken
held request accepted only once its lane is deskewed  assertion at the accept, unless a failure or the bound ended the hold
no state without a move                               deadlock check (stuttering)
requests answered and lanes settled                   liveness
====================================================  ==========================================

The data-safety invariant follows from the ALIGN map rule. Data rows after an ALIGN row are striped over the map in that row, and the receiver reads them with that map because rows keep their order. The rows can only be lost if a lane in the map is powered down at either end while the map is in force, so the invariant requires every lane of every TX map to be powered at both ends, and every lane of every RX map to be powered at the receiver.

The liveness property says that from every reachable state a state can be reached in which faults have stopped, no request is pending, no commit is in progress and no undo is due, both ends have the same table, every TX map is the active set of its table and equals the far end's RX map, every active lane is up and deskewed at both ends and each end's last ALIGN names the other's committed set. As for the retry model, it holds under a fair scheduler and says nothing about time.

The cover points of the commit model check that one commit promotes a cold spare to active, that a refused warm-up leaves the lane cold and powered down again, and that a lane is powered down at one end while the other still has it powered. The cover points of the failure model check that two automatic requests meet, that two automatic requests are both accepted and the lanes settle, that a repaired lane comes back as a hot spare, and that the hot spare takes over after lane 0 fails in both directions.

Active lanes only
~~~~~~~~~~~~~~~~~

The constant ``LSET_ON_HOT`` chooses the lanes for LSET rows. With it false, requests and answers are sent and decoded on active lanes only. ``model/run.sh`` generates this variant of the failure model and passes only if it fails its liveness property. It fails in the review case. Lane 0 is active and lane 1 is a hot spare. Lane 0 fails in both directions and both ends drop it. Each end sends an automatic request that makes lane 1 active, but the request goes on lane 0 only and is lost, and so are all its repeats. The link stays down with a healthy spare.

With ``LSET_ON_HOT`` true (the specification's rule) the model passes.

Lane-set decisions
~~~~~~~~~~~~~~~~~~

The models fix these rules. The specification must state them and the RTL must follow them.

* ALIGN rows name the lane set in force by the low four bits of the tag of its request. A new request takes a tag whose low four bits differ from those of the set in force. Because an end sends no request until the far end's ALIGN rows name its committed set, every older ALIGN row from the far end has arrived by then, and only the set in force can be confused with a new one.
* An end sends no request of its own, manual or automatic, until the far end's ALIGN rows name the set that the end has committed. An automatic request waits for this too.
* A lane that leaves the set is powered down when it is cold in the committed table, is in neither map, and the far end's ALIGN rows name the committed set. The map alone does not show that the far end has switched (see Findings).
* Two requests that meet are settled without the master bit when the master bits are equal: the lower table wins, then the lower tag, and two automatic requests that tie in both are both accepted, so both ends commit one table under one tag. The end whose request loses drops it as refused. The winning request still needs the lane check, so two manual requests may both end refused.
* The receiver checks only the lanes that a manual request makes active. A commit that powers a cold lane therefore warms it up as a hot spare with a request of its own, and sends its table only once the lane is up at the committing end. The far end may still refuse the table, and the warm-up lanes then go back by an automatic request, which the far end must accept.
* A failed warm-up is undone by an automatic request, not a manual one, so that the undo can't be refused and leave a lane powered that no commit asked for.
* An automatic request that adds a lane not yet deskewed at the receiver is held rather than refused, so the requester keeps it pending and repeats it. The hold ends at a failure of the holding end or at its bound, so that failure handling never waits behind a lane that does not deskew.
* Two automatic requests that are accepted together (same table, same tag) are never held, because each end accepts the other's at once.
* The holding end starts no manual commit until the hold ends or its bound passes.
* A lane is not rejoined while a commit is in progress or its undo is due, and at the far end not while the table in force is a warm-up table, so that failure handling does not take a warm-up lane into the set before the committed table.
* An automatic request makes the failed lane a hot spare and picks the lowest hot spare that is up at the requesting end.
* The committed size is set by manual commits only.
* The four LSET words of a request are one unit. If one is damaged the request is lost and its repeat covers it.
* ALIGN rows go on every lane that is powered and up, so a lane waiting to be powered down still carries them.
* At a reset of the far end's link domain an end returns to the reset table under tag 0, drops its own request, refuses a commit in progress and forgets the far end's last request and any held request. The far end does the same at its own reset, so both hold one table, and the far end's first request after its reset, which takes tag 1 again, is judged as new.
* A lane that has not been up since the last link reset of either end is not a failure until the start bound has passed (2,343 cycles from the first lane up at that end in the RTL), so the lanes of a starting link are not dropped one by one and a lane that never comes up does not keep the link down.

Lane-set findings
~~~~~~~~~~~~~~~~~

Each case was found by an earlier version of the model that lacked the rule named, except the last three, which were found in simulation. Each is a directed test for the RTL. The final models were not run again with each rule removed.

Request accepted, then overtaken
  Lane 0 is active and lane 1 is a hot spare. One end commits a manual change that makes lane 1 active, and the other accepts it. Lane 0 then fails towards the accepting end, which drops lane 0 and sends an automatic request before its accept reaches the committing end (or the accept is lost). The committing end sees an automatic request while its manual one is pending, treats this as a collision it has lost, drops its request and accepts. The two ends now have different committed sizes, and with other orders the tables differ as well. An end must not send a request of its own until the far end's ALIGN rows name the set that it has committed.

Power-down on an old map
  Lane 0 fails from one end to the other, and the automatic request moves the active lane to lane 1, which both ends accept. One end has not sent ALIGN rows since, so its TX map is still lane 0. The other end then commits a manual change that retires lane 1, which is accepted because lane 0 is still up at the receiving end. That end's last ALIGN from the committing end still shows lane 0 only, so lane 1 looks unused, and it powers lane 1 down. The committing end's ALIGN rows, already sent, move its data to lane 1. Data now goes out on a lane the far end has powered down. The power-down must wait for ALIGN rows that name the committed set.

Last active lane lost with a cold spare
  One end retires the hot spare (lane 1 becomes cold) and the other accepts and powers it down. Lane 0 then fails. The automatic request drops lane 0, no lane carries LSET rows, and the link stays down although lane 1 is healthy. The specification does not say how the link comes back in this case, because failure handling never uses a cold spare. The failure model allows a failure only while another lane stays active or hot, and the commit model has no failure, so this case is outside both. It is an open question for the specification.

Two automatic requests with equal master bits
  Both ends leave reset with master bit 0. Lane 0 fails in both directions, and both ends send an automatic request at about the same time. With the earlier rule (the master's request wins, so with equal bits neither does) each end refuses the other's request and drops its own, the lane stays down, and both send new requests that meet again, without end. This was seen in simulation. The models can't show it, because their liveness property asks only that some order of events settles, and an order in which one request arrives before the other is sent always exists. A copy of the failure model with the earlier rule passes. The unit test cases ``case_equal_masters_same`` and ``case_equal_masters_differ`` of the lane-set testbench check the rule in force with both master bits at 0, where both ends send their requests within one cycle of each other.

Joint rejoin held at one end
  Lane 1 is dropped from a set of two and comes up again. Both ends send an automatic request that makes it active, with the same tag, so each must accept the other's. Lane 1 then drops and comes up again at one end and is not yet deskewed there, so that end holds the far end's request, while the far end accepts this end's request and commits. Nothing is pending at the far end, and the tables differ. Joint requests must not be held. The first version of the rejoin model found this, and the unit test case ``case_rejoin_joint`` of the lane-set testbench covers it.

Far end rejoins a warming lane
  Every lane is active and one lane is outbound only. A commit makes it bidirectional again, so the warm-up table makes it a hot spare. At the far end the active set is now below the committed size, and once the lane is up it sends an automatic request that makes it active. That request beats the final table of the commit, which is refused, and the warm-up is undone. The far end must not rejoin a lane while the table in force is a warm-up table. The models can't reach this case, because with two lanes no warm-up table leaves the set below its size. The unit test case ``case_widen_full`` of the lane-set testbench covers it.

Far end reset during an exchange
  Every lane is active. A lane from A to B loses lock at B, and B sends an automatic request that takes it out, which A accepts. B resets its link domain before A's accept reaches it. A keeps the new table and waits for B's ALIGN rows to name it, while B comes back on the reset table under tag 0 and waits for A's. Neither sends a request again, a commit waits for ever and a later failed lane is not replaced. After a manual request of B the same happens, and a request of B that repeats a tag of before its reset is answered with the old answer and not carried out. The lane set must take part in a reset of the far end's link domain. The reset models check the rule, and ``model/run.sh`` also generates the commit reset model with ``FAR_RESET_FORGETS`` false, in which the far end keeps its lane set, and passes only if that fails the invariant on tables. The top-level test ``mlane_far_reset`` and the far-reset cases of the lane-set testbench cover it in the RTL.

What the lane-set models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* A lane failure during a commit, and an automatic request that meets a manual one. The commit model has no failure. A copy of the commit model with one failure allowed after the commit, from a hot spare only, did not finish within five minutes. The unit test cases ``case_collide_auto`` and ``case_fail_during_change`` and the random cases of the lane-set testbench cover them in simulation.
* More than two lanes, the off role and one-way lanes. The directions word is not modelled, and neither is the warm-up of a one-way lane whose quiet direction is needed again, or the comparison of the directions words in a collision.
* The ALIGN interval of a table. It is one more table field, compared below the directions in a collision, so it adds nothing to what the models check about ownership, order and progress. The lane-set testbench checks it in the RTL, with the interval that each end's receiver takes for the far end's ALIGN pairs.
* Different master bits in the commit, rejoin and reset models. There both are at their reset value, so collisions are settled by tables and tags only. The master failure model sets end 0's bit.
* A commit that overtakes another one, which the specification allows only after a user-domain reset. There is one manual commit per run.
* The two ALIGN pairs that the RTL waits for after the warm-up lanes are up, and the 2,343-cycle warm-up bound. The bound is a rule that may fire at any time.
* The 2,343 cycles of the start bound. It is a rule that may fire at any time once a lane of its end is up.
* More than one failure. The rejoin of a lane to a set below its committed size is reached only in the rejoin model, which has no repair and no failure in one direction.
* The 64-cycle repeat of a request and the 2,343-cycle bound of a hold. The repeat is a rule that may fire while the request is pending, and the bound a rule that may fire while a request is held.
* The deskew itself. A lane is deskewed at each end by a rule of its own, so a switching ALIGN pair sent close after a regular one, and the tag rule of a deskew join, are covered by the multi-lane unit test instead.
* A check that a repeated tag names the same request. Tag aliasing needs many requests that are dropped without reaching the far end, and it is not covered. A rejoin model in which the failure rule could send a request with no active lane (which the RTL never sends) ran into such an alias, an old answer taken for a new request with the same tag modulo 4. The failure rule now sends no such request, as in the specification.
* Losing every lane other than at a link reset, more than one link reset, both ends in reset together, a lane failure after a link reset other than the dead lane 0 of the dead-start model, and the cold-spare case above. The lanes of the RTL bring the flag at different times, and a flag that arrives while a lane that receives is ACTIVE is ignored. The models take the flag once and before any lane is up.
* Data, replays and the switch row itself. The replay from A after an automatic switch is not modelled.
* Timing, as in the retry model. The takeover and reconfiguration time targets are measured in simulation.

Results
-------

==================================  =========  ==========  ==============================
model                               states     run time    result
==================================  =========  ==========  ==============================
``retry.m``                         1,896,368  272 s       no error, covers hit
``lane_set.m``, commit model        80,284     6 s         no error, covers hit
``lane_set.m``, failure model       104,736    6 s         no error, covers hit
``lane_set.m``, master failure      965,760    111 s       no error, covers hit
``lane_set.m``, rejoin model        647,688    43 s        no error, covers hit
``lane_set.m``, active lanes only   5,740      1 s         liveness violated, as expected
``lane_set.m``, reset commit model  514,312    17 s        no error, covers hit
``lane_set.m``, reset failure       123,232    5 s         no error, covers hit
``lane_set.m``, dead-start model    764,852    107 s       no error, covers hit
``lane_set.m``, far end keeps set   400        0 s         tables invariant violated, as expected
==================================  =========  ==========  ==============================

The figures were measured with ``model/run.sh`` (the ``make model`` target) on an 8-core host with a load average of about 30 from other jobs. The master failure and rejoin figures are from the same variants generated and checked one by one, at a load average of about 35 to 40, after the early commit was added. Each run time counts the check only, not the generation and compilation of the verifier, and it depends on the load of the host. The retry model took about two minutes on a lightly loaded host, so on a busy host it comes close to the five-minute limit. The whole ``make model`` run, with generation and compilation, took 7 minutes of wall time at a load average of about 33, of which the lane-set models took about one minute. The three reset rows are from a later ``make model`` run at a load average of about 9, in which every model passed with the state counts above and the retry model took 113 s. The dead-start row is from a later ``make model`` run at a load average of about 25, in which every other lane-set model passed with the state counts above and the retry model, which was not changed, did not finish within its five minutes.
