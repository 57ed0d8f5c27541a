Rate regulators
===============

``okn_regulator`` keeps three GCRAs for each of the 64 groups: a peak
GCRA(T_p, tau_p) and a sustained GCRA(T_s, tau_s) on commands, and a
GCRA(T_b, tau_b) on bytes. All three use the virtual scheduling form of
"Verkehrslastregelung in ATM-Netzen", section 6.2.3.2. An arrival at time t
conforms when t is not earlier than TAT - tau, and TAT then becomes
max(TAT, t) + T. A zero increment turns that GCRA off.

The arbiter never waits on the regulator. Each group's verdict sits in flops
at the port as an open bit and an allowance, the number of back-to-back
admissions (0 to 8) that conform to every contract of the group. An
admission enters the update pipeline in its own cycle, and its new release
time reaches the verdict flops nine cycles later, so a backlogged group can
be admitted every 14 cycles. The allowance follows six cycles after the
release.

The unit has four pieces. ``okn_regulator`` holds the per-group request
flags, picks groups for background operations, and owns the verdict flops
and the port. ``okn_regulator_pipe`` holds the parameter and state RAMs,
updates the TATs through ``okn_gcra`` and writes the state back.
``okn_regulator_verdict`` turns the updated TATs into the release time and
the allowance. ``okn_gcra`` is the pipelined test-and-update primitive.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Use
   * - ``ctrl_all_clear``
     - in
     - logic
     - one-cycle pulse at the end of a controller reset
   * - ``mbx_reg_cfg_valid``, ``mbx_reg_cfg``
     - in
     - ``group_cfg_t``
     - writes one parameter of one group
   * - ``arb_reg_admit_valid``, ``arb_reg_admit``
     - in
     - ``group_admit_t``
     - 1 to 8 commands admitted for a group in this cycle
   * - ``arb_reg_charge_valid``, ``arb_reg_charge``
     - in
     - ``group_charge_t``
     - length of one parsed command in 512-byte units (0 to 2048)
   * - ``reg_arb_open``
     - out
     - logic per group
     - flops, the group conforms
   * - ``reg_arb_allow``
     - out
     - ``admit_cnt_t`` per group
     - flops, 0 when closed, else 1 to 8
   * - ``reg_all_time``
     - out
     - ``okn_time_t``
     - free-running cycle counter, reset by ``rst_n`` only

None of the inputs has a ready. Admissions, charges and parameter writes can
all arrive in one cycle, for one group or for different groups, and none is
lost.

Number format
-------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Unit
   * - counter ``reg_all_time``
     - 40 bits
     - cycles
   * - T and tau of each contract
     - 32 bits
     - cycles with 8 fraction bits
   * - TAT
     - 48 bits
     - cycles with 8 fraction bits
   * - T_b
     - 32 bits
     - cycles per 512-byte unit, 8 fraction bits
   * - release time in the verdict flops
     - 40 bits
     - whole cycles, rounded up
   * - charge sums of a group
     - 11 bits and 22 bits
     - commands and 512-byte units

All time comparisons are taken modulo 2^48 (2^40 for whole cycles), so they
hold while the two values are less than 2^39 cycles apart. Every update
clamps its TAT to at most t + L, the lead bound of the interface
specification (Rate regulators), with t the time of the operation, and the
sweep lifts a TAT that falls behind the counter (see
Scrub and controller reset). Together with a limit of less than 2^24
cycles this keeps every compared pair within range.

Verdict
-------

The arbiter samples ``reg_arb_open`` and ``reg_arb_allow``
``REG_VERDICT_LEAD`` (3) cycles before it raises ``arb_reg_admit_valid``,
and the admission time is ``reg_all_time`` in the cycle the admission is
valid. The port in cycle x therefore describes an admission at x + 3.

- The release time of a group is the earliest whole cycle at which one more
  command conforms to every contract that is on: the latest of
  TAT_p - tau_p, TAT_s - tau_s and the byte release below, rounded up.
- The open bit is a flop per group. A verdict write sets it when the
  release is at most five cycles after the write cycle, and clears it
  otherwise. After that, the open bit is set in the cycle the counter plus
  five equals the release, and it stays set until the next verdict write.
  An equality test per group is enough because the counter steps by one.
  In the cycle of a verdict write the equality test still sees the old
  release, so the verdict write has priority over it.
- A group whose byte contract is blocked (below) never opens until its next
  verdict write. A group with every contract off is always open.
- The allowance is 1 + floor(slack / T) per contract, at most 8, where
  slack is the time left before the next increment would break the limit,
  taken at the earliest cycle an admission can use the new allowance. Time
  beyond TAT earns nothing, so idle time never turns into a burst larger
  than 1 + floor(tau / T). A verdict write sets the allowance to 1, and the
  full allowance is written six cycles later. The port shows
  max(allowance, 1) while the group is open.

The port flops show the open bit and allowance of a group unless the group
is gated. An admission gates its group from the next cycle until the
verdict write of its own operation, and a parameter write gates its group
until the verdict write of an operation that read the new value. The
arbiter must not admit the group again until it has seen the verdict close
and open again.

With an admission of k commands, TAT_p and TAT_s advance by k increments
at the admission time. From an admission in cycle a, the verdict write is
in cycle a + 9, the port shows the new verdict from a + 11, and the next
admission can land at a + 14. A backlogged group with tau = 0 therefore
keeps its rate for every T from 14 cycles up. The data path carries one
512-byte command every 16 cycles.

Byte rule
---------

The byte GCRA is charged when parse knows the length:
TAT_b = max(TAT_b, t) + units x T_b at the time t the charge is applied, so
idle time is never credited.

Until its charge arrives, an admitted command is counted as a maximum
transfer (2048 units, 1 MB). With u admitted commands not yet charged, the
(u+1)-th may be admitted when max(TAT_b, t) + u x 2048 x T_b - tau_b <= t.
Each group keeps u in its state (admissions add k, every charge subtracts
one, also the zero-unit charges of commands without data). A single busy
queue is therefore not held to one command per host round trip, and the
overshoot is at most one maximum transfer for each uncharged command.

The byte release is max(TAT_b, t) + (units + 2048 u) x T_b - tau_b, with u
taken after the operation. It comes from a fourth ``okn_gcra`` whose count
is units + 2048 u, so no multiplier is needed. That count is added in a
stage of its own, so the byte release comes a stage after the others. When
the byte release lies after the updated TAT_b, the reservation alone exceeds
tau_b and the byte contract is blocked until a charge arrives, whatever the
time. This test is made at full precision, as TAT_b + tau_b against the TAT
of the fourth GCRA, because the release rounded up to a whole cycle lies
after any TAT_b with a fraction even when nothing is reserved.

Large charges under a large T_b can push TAT_b far ahead. One 1 MB charge
at the largest T_b moves it by about 2^35 cycles, so eight of them reach
L. A charge that would take TAT_b past t + L sets it to t + L, and the
debt beyond L is lost. The reservation is clamped the same way, and a
clamped reservation blocks the byte contract, because the clamped value can
lie within TAT_b + tau_b when the full reservation does not. This never
holds a group longer than the unbounded rule would. The full reservation
less tau_b then lies at least L - 2^24 cycles ahead, and the sweep writes a
new verdict within 2^19 cycles, so the group gets a verdict from the full
reservation long before that release comes.

Operations
----------

One operation per cycle enters the pipeline. There are two kinds:

- An admission issues in the cycle it arrives, with the group from the
  port. It also takes the group's charge sums, so a backlogged group has
  its charges applied with its admissions. It updates all three TATs and
  u.
- A background operation carries everything else pending for one group:
  the charge sums, a parameter refresh and a sweep refresh. It updates
  TAT_b and u, and applies TAT = max(TAT, t) to TAT_p and TAT_s, which
  changes no verdict.

Every operation that is not cancelled writes the whole state word of its
group at stage 6.

Per group we keep in flops the charge sums, a parameter refresh flag, a
sweep refresh flag and an in-flight bit. The charges pending for a group
belong to commands that were admitted, and not yet charged, when the group
last issued an operation that was not cancelled. Each of them held a command
tag then, so there are at most 1,024 of them with at most 2,048 units each.
The sums are 11 and 22 bits wide and hold that without saturating. An
admission that takes over the charges of a cancelled operation adds two
parts of the same set, so its sum keeps these widths. A group is ready for a
background operation when it has something pending and nothing in flight.
The next background group is picked from a rotating start among the ready
groups and held in a flop, and it issues in the next cycle without an
admission if it is still ready. The in-flight bit is set by every issue and
cleared by the verdict write of the newest operation of the group.

Operations of one group are serialized except in one case: an admission
may issue while a background operation of its group is in flight, because
an admission never waits. Only an admission cancels, and the older
operation is then cancelled as follows:

.. list-table::
   :header-rows: 1

   * - Admission issues while the background operation is
     - Outcome
   * - at stage 6 or earlier
     - the background operation writes no state and no verdict. The
       admission read the state from before it, so the admission also
       applies its charges, and its parameter and sweep refresh flags are
       raised again. The pipeline finds that operation by comparing the
       issuing group with stages 1 to 6, where at most one background
       operation of a group can be.
   * - at stage 7 or 8
     - the state write stands and the verdict write is dropped. The
       admission read the updated state.
   * - at stages 9 to 14
     - the verdict write of stage 9 stands, the allowance write is
       dropped, so the allowance stays 1 until the admission's own
       allowance write
   * - at stage 15
     - the allowance is written, but the gate hides it and the admission's
       verdict write sets it back to 1

An admission is never cancelled. A background operation cannot issue until
the admission's verdict write, and the gate keeps the arbiter from
admitting the group again before it.

Background pick
~~~~~~~~~~~~~~~

The pick made in cycle c is held for cycle c + 1 in three forms: the group
number (``pick_group_q``, which addresses the RAMs at issue), the same group
one-hot (``pick_onehot_q``), and the rotating start as a mask of the groups
at or above it (``pick_start_mask_q``). A held pick issues in c + 1 when it
is valid, the group is still ready (the AND of the one-hot and the ready
flags, reduced) and no admission arrives.

The candidates in cycle c are the ready groups less the group of an
admission in c, and less the held pick when it is valid and no admission
arrives. A held pick that is no longer ready is not a candidate in any case,
so the candidates are formed bit by bit and the reduce is used only for the
issue. When an admission of another group takes the cycle, the held pick
stays a candidate and is picked again unless another candidate now comes
ahead of it.

The pick is the lowest candidate in the start mask, otherwise the lowest
candidate. It is one search over 128 entries, the masked candidates ahead of
all candidates, done as a tree of pairs seven levels deep. When the held
pick issues, the start mask moves to the groups above it. After group 63 the
mask is empty and the search starts at group 0. ``rst_n`` sets the start
mask to all ones (start at group 0) and clears the valid bit of the held
pick, and ``ctrl_all_clear`` leaves the start mask as it is.

``ctrl_all_clear`` does not enter the candidates. In a clear cycle the held
pick does not issue, because the issue to the pipeline (``issue_valid``) is
gated by the clear, and the pick made is dropped by clearing its valid bit.
The flags and charge sums take the clear ahead of any issue. The next cycle
picks from the flags the clear left (every group ready with a parameter
refresh), and the first background operation issues two cycles after the
clear.

Update pipeline
---------------

Stage n is n cycles after issue.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - issue, read the parameter RAM and the state RAM
   * - 1
     - replace never-written parameters by zero and a cleared state by the
       current time, compute u and the byte count, start the peak, sustained
       and byte ``okn_gcra`` instances
   * - 2
     - add the byte release count, units + 2048 u
   * - 3
     - start the byte release ``okn_gcra``
   * - 6
     - updated TATs and the peak and sustained releases, state write-back,
       compare the two releases with each other and with the counter
   * - 8
     - byte release, its TAT and its clamp flag, compare the release with
       the other two and with the counter, and the TAT with TAT_b + tau_b
   * - 9
     - pick the latest release, verdict write
   * - 6 to 11
     - exact releases, time of use, and slack of each contract
   * - 12 to 15
     - restoring division of each slack by its increment, one bit a stage
   * - 15
     - the allowance is the minimum over the contracts, allowance write

``okn_gcra`` returns the updated TAT and the release TAT - limit rounded up
to a whole cycle, five cycles after its inputs, and a flag when the TAT was
clamped to t + L. The product is formed at its full width, so a product of
2^46 or more (a 24-bit count times a 32-bit increment) is seen as past the
bound instead of wrapping. The lead max(TAT - t, 0) is added to the product
over stages 4 and 5, split at bit 24 like the TAT itself, and the carry into
bit 46 selects t + L and its release in stage 5. The release of t + L is
added in the same two stages beside the others. The inputs pass only into
registers and the first levels of the product tree, so the unit meets the
port budget. No stage holds more than one 32-bit add or compare. TAT - t is
formed in stage 2 with its upper half taken both ways, the other 48-bit adds
are split at bit 24 over two stages, and each product is a carry-save tree,
finished after the stage 1 register, followed by a split add. Each 40-bit
compare is split at bit 20 with the upper half taken both ways.

``okn_regulator_verdict`` takes its inputs from the pipe at stages 6 and 8.
The half compares on those inputs are built in three 8-bit blocks, the
upper two formed for both carries and selected by AND and OR. The TATs and
taus of stage 6 and the reservation of stage 8 go straight into registers,
and the exact releases and TAT_b + tau_b are full-width adds in stage 7,
which holds no other logic. The byte slack is formed as (time of use +
tau_b) - reservation, the same value modulo 2^48, with the first add in
stage 8 on registered values. The allowance of each contract is a level
vector, so the least of the three is an AND and one encode.

Alone at its layout sizes (``syn/run_flow.sh unit okn_regulator_verdict
pnr``) the unit misses by 31.6 ps on 7 endpoints, all from
``in_release_b`` through its split compares with the other two releases
(``cmp_pb_s9`` and ``cmp_sb_s9``).

Each operation carries a cancel bit, which is set when an admission of the
same group issues behind it. The state write at stage 6 also counts an
issue of the same group in that cycle, because that read returns the old
data.

A background operation never cancels an older one. It issues no earlier
than stage 10 of the older operation, because the in-flight bit clears at
the older verdict write, so the older allowance write at stage 15 lands
before the newer verdict write at its own stage 9 sets the allowance back
to 1. That allowance was computed without the newer operation's charges.
It is still safe, because a charge replaces the units reserved for an
uncharged command by its real count, which can only raise the byte
allowance at a given time of use, and the sweep moves TATs only up to the
current time, which changes no verdict. A parameter refresh, the only
background work that can lower an allowance, gates the group until its own
verdict write. Cancelling the older allowance write instead would keep a
group whose charge follows each admission at an allowance of 1 until the
allowance write of the charge's own operation (28 cycles after the
admission instead of 17 in the regulator unit test).

.. list-table:: Where two requests meet
   :header-rows: 1

   * - Case
     - Outcome
   * - admission and a picked background group in one cycle
     - the admission issues, the background group stays ready and is
       picked again
   * - charge for a group in flight, or in the cycle its background
       operation issues
     - summed, applied by the next background operation
   * - admission and parameter write for one group in one cycle
     - the admission uses the old parameter, the refresh recomputes the
       verdict, and the group stays gated until then
   * - parameter write while an operation of the group is in flight
     - that operation may use either value, the gate holds until the
       refresh
   * - two parameter writes to one group in consecutive cycles
     - the second merges into the word of the first (bypass below)
   * - live verdict write and an admission of the group in one cycle
     - the write happens, the admission sets the gate and the in-flight
       bit, which win over the clear
   * - ``ctrl_all_clear`` with operations in flight
     - every operation is dropped and no verdict or allowance is written.
       A state word written in the clear cycle is never used, because the
       clear marks the state of every group as cleared
   * - ``ctrl_all_clear`` and a held pick, or a pick being made
     - the held pick does not issue, the pick made is dropped, and every
       group is picked again from its refresh flag

Parameter RAM
-------------

The six parameters of a group are one 192-bit word. The RAM is kept twice,
so that a parameter write can read the group's word from the second copy
without taking the pipeline's read port. A write arriving in cycle w reads
the second copy in w, merges the new value in w + 1 and writes both copies
at the end of w + 1. When the previous cycle merged a word of the same
group, that word is used instead of the RAM data. The refresh flag is set
at the end of w + 1, so the refresh reads the new word. Parameters never
written since ``rst_n`` read as zero through a valid bit per parameter and
group.

Scrub and controller reset
--------------------------

A sweep raises a refresh for one group every 2^13 cycles, so every group
passes through the pipeline at least once in 2^19 cycles, half the required
2^20. A TAT therefore falls less than 2^19 cycles behind the counter
however long a group is idle, and an open bit that was set stays set.

``ctrl_all_clear`` flushes the pipeline, drops pending charges, and marks
every group's state as cleared, so its TATs restart at the time of its next
operation and u is zero. Parameters are kept. Every group is gated and
refreshed, and it reopens when its refresh has been through the pipeline,
about 75 cycles later with 64 groups. ``rst_n`` also clears the
parameters, so every group is open with an allowance of 8.

A zero limit with a fractional increment loses the fraction at each
admission, because admissions fall on whole cycles and TAT restarts from
the admission time. A limit of one cycle (256) avoids this.

Assertions
----------

``okn_regulator_chk`` is bound into ``okn_regulator``. It checks that an
admission counts 1 to 8 commands, was allowed by the verdict the arbiter saw
``REG_VERDICT_LEAD`` cycles earlier, and does not hit a gated group. It
also checks that every admission conformed to both command GCRAs at its own
time, that the allowance is 0 exactly when the group is closed, that the
charge sums stay within 1,024 commands and 1,024 x 2,048 units, that a
background operation never issues for a group in flight, and that an
admission is never cancelled. ``okn_gcra_chk`` checks the primitive's
latency, that a policed late arrival keeps its TAT, that an updated TAT is
never behind the arrival and never more than L ahead of it
(``a_lead_bounded``), that a clamped TAT equals t + L and the clamp is
taken exactly when max(TAT, t) + n x T reaches it (``a_clamped_at_bound``),
and that the release is the updated TAT minus the limit rounded up.

Verification
------------

The GCRA unit test drives ``okn_gcra`` with arrivals every Ti < Tc. With a
zero limit every other arrival fails. With a limit tau, the arrival k + d
after one that found TAT behind it fails exactly when d x Ti < d x Tc - tau,
as in "Traffic Policing" (GCRA policing of CBR and VBR sources), and the
loss ratio measured over whole periods steps as 1/(d+1). The sweep runs Ti
from Tc - 0.25 to Tc - 40 cycles against Tc = 100.5 cycles and tau = 10
cycles, and across the wrap of the counter. The test also runs 4,000
random updates at a count width of 24 with leads drawn up to L, the exact
cases one fraction step either side of the bound, products past 2^47 and
2^48, and the reservation of 19 uncharged 1 MB commands at the largest
T_b. The TAT, the clamp flag and the release are checked against
min(max(TAT, t) + n x T, t + L).

The regulator test runs eight groups against a behavioural admission driver
that obeys ``REG_VERDICT_LEAD`` and a charge driver. Expected values come
from the contracts:

- every pair of admissions i < j of a contract meets
  (j - i) T <= (a_j - a_i) + tau, which is the window bound
  1 + (w + tau) / T.
- for bytes the same holds with T weighted by the lengths of the commands
  between i and j, and a model of the byte rule, with charges applied as
  soon as they reach the port, must allow every admission.
- the longest run at the peak rate equals MBS = 1 + floor(tau_s / (T_s - T_p))
  ("Verkehrslastregelung in ATM-Netzen", section 6.1 item b, equation (5)).

.. list-table:: Measured results (seed 5)
   :header-rows: 1

   * - Case
     - Contract (cycles)
     - Result
   * - dual contract, 100,020 commands, charges 50 to 400 cycles late
     - T_p 12, tau_p 24, T_s 20.5, tau_s 400
     - rate 1.00020 x 1/T_s
   * - zero limit, 20,500 commands
     - T_s 100, tau_s 0
     - rate 0.99996 x 1/T_s
   * - every charge 1,150 cycles late, ample byte rate
     - T_s 200, tau_s 0, T_b 0.05, tau_b 2000
     - rate 1.00000 x 1/T_s
   * - on/off source
     - T_p 30, T_s 120, tau_s 1000
     - longest burst 12, MBS 12
   * - mixed lengths 0 to 2048 units, charges up to 1,500 cycles late
     - T_b 4, tau_b 20,000
     - byte use 1.011 of the contract, window bound held
   * - 1 MB commands charged 20,000 to 30,000 cycles late
     - T_b 1, tau_b 3000
     - byte rule held, 157 commands
   * - idle across 2^39 (two forced jumps of the counter)
     - T_s 100 and tau_s 0, or T_p 40, T_s 100 and tau_s 600
     - rate 1.00000, burst equal to MBS, first admission at once
   * - tau_s cut from 1000 to 0 while waiting, write swept over 13 cycles
     - T_s 2000
     - port opens 1997 cycles after the admission in every case, which is
       the new release less ``REG_VERDICT_LEAD``
   * - parameter write to an idle group, admission of another group
       forced in one cycle from the write to six cycles after it
     - every parameter zero
     - the group reopens 14 cycles after the write, and 15 only when the
       admission comes three cycles after it, the cycle its held pick
       would issue
   * - four byte-only groups, twelve commands of 1, 16 and 239 units each
       in turn, charged 40 cycles late
     - T_b 1.5, 3.5, 0.5 and 2.25, tau_b 0
     - all admitted, the twelfth 1,713, 3,275, 956 and 2,298 cycles after
       the first, each within the byte time of the first eleven plus 70
       cycles a command
   * - forty 1 MB commands charged while 22 other groups take every
       admission cycle, so no background operation can issue
     - T_b 1 from after the admissions, tau_b 0
     - the sums reach 81,920 units, and the group is admitted 81,924 cycles
       after the other groups stop (81,920 expected)
   * - twenty-four 1 MB commands admitted, then T_b raised to its maximum
       before any of them is charged
     - T_b 1/256, then 0xFFFFFFFF, tau_b 0xFFFFFFFF
     - closed through the charges and two sweeps, admitted 3 cycles after
       the bound set by the last charge, less tau_b (counter moved
       forward)
   * - controller reset
     - T_p 30, T_s 120, tau_s 1000
     - closed, reopened from the kept parameters, burst equal to MBS

The reopening loop is measured behind the real arbiter in
``dv/unit/reg_arb``. Backlogged zero-limit groups run one at a time at T_s
13, 16, 20 and 24 cycles (``rate_tau0_short``), three together at T_s
33.3, 40.5 and 47 (``rate_tau0``), and eight together at T_s 20
(``rate_many``). The groups at T_s 13, 16 and 20 also have a byte contract
that their charges update but that never binds. Every case also checks the
burst and window bounds. ``make test`` runs each reg_arb case on 20,000
commands per group, with the rate taken from a least-squares slope.
``make rate`` runs the same cases on 101,000 commands per group, which is
the length the rate target is stated for.

Each rate line also gives two delays. The regulator delay counts the cycles
by which the port opened later than the earliest admission the command
contracts allow. The arbiter delay counts the cycles by which an admission
landed later than the open port allowed, which a zero limit cannot make up.

.. list-table:: Zero-limit rates behind the arbiter (seed 3, ``make test``)
   :header-rows: 1

   * - Case
     - Measured over model rate
     - Regulator delay (cycles)
     - Arbiter delay (cycles)
   * - T_s 14, one group, byte contract
     - 0.99996
     - 0
     - 27
   * - T_s 16, one group, byte contract
     - 1.00000
     - 0
     - 0
   * - T_s 20, one group, byte contract, mixed lengths
     - 0.99710
     - 0
     - 1,271
   * - T_s 24, one group
     - 0.99972
     - 0
     - 129
   * - T_s 33.3, 40.5 and 47 together
     - 0.99688, 0.99750, 0.99688
     - 0
     - 2,515 to 3,143
   * - T_s 20, eight groups together
     - 0.99189 to 0.99326
     - 0
     - 2,636 to 3,746

Over 101,000 commands per group (``make rate``) the same groups measure
0.99984 at T_s 14, 1.00000 at 16, 0.99634 at 20 and 0.99958 at 24, and
0.99688, 0.99750 and 0.99688 at 33.3, 40.5 and 47 together, again with no
regulator delay. The rate and eight-group cases were not run at that
length.

The regulator reopened every zero-limit group at the earliest cycle its
contract allows. What these cases lose comes from admissions that landed
later than the open port allowed, because another queue held the
arbiter's cycle or the queue had eight unfetched entries. A zero limit
cannot make that up, and with eight groups at once the loss passes 0.5%
(``rate_many``, a known issue). The ``limit_sweep`` case, one group at a
time with a short host latency, measures 1.00000 at every T_s from 16 to
48.

The regulator test also tightens tau_s of a waiting group so that the
refresh's verdict write falls in the cycle where the equality test sees
the old release, over a range of offsets around that cycle, and checks
that the group stays closed until the new release.
