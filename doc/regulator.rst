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
admissions (0 to 8) that conform to every contract of the group. The
verdict is recomputed in a pipeline after every change to the group, and the
open bit is compared with the counter every cycle in between.

The unit has four pieces. ``okn_regulator`` holds the per-group request
flags, picks the next group for the pipeline, and owns the verdict flops and
the port. ``okn_regulator_pipe`` reads the group's parameters and state,
updates the TATs through ``okn_gcra`` and writes the state back.
``okn_regulator_verdict`` turns the new TATs into a release time and an
allowance. ``okn_gcra`` is the pipelined test-and-update primitive.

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
     - 40 bits and a fraction flag
     - cycles

All time comparisons are taken modulo 2^48 (2^40 for the counter), so they
hold while the two values are less than 2^39 cycles apart.

Verdict and lookahead
---------------------

The arbiter samples ``reg_arb_open`` and ``reg_arb_allow``
``REG_VERDICT_LEAD`` (3) cycles before it raises ``arb_reg_admit_valid``,
and the admission time is ``reg_all_time`` in the cycle the admission is
valid. The verdict therefore describes conformance three cycles ahead:

- The release time of a group is the latest of TAT_p - tau_p, TAT_s - tau_s
  and the byte release below, over the contracts that are on. It is
  rewritten whenever the group's TATs change.
- Every cycle, each group compares its release time with the counter plus
  8, which is the three cycles of lead and five cycles of adder, compare and
  port flops. The compare is split at bit 20 over two stages.
- The allowance is 1 + floor(slack / T) per contract, at most 8, where
  slack is the time left before the next increment would break the limit,
  taken at the earliest cycle an admission can use the new verdict. Time
  beyond TAT earns nothing, so idle time never turns into a burst larger
  than 1 + floor(tau / T). The port shows max(allowance, 1) while the group
  is open, because the allowance is only refreshed by the pipeline while the
  open bit follows the counter.

An admission or a parameter write closes the group from the next cycle
until its operation has come back through the pipeline and the open bit has
caught up with the new release time. The arbiter must not admit the group
again until it has seen the verdict close and open again. With an admission
of k commands, TAT_p and TAT_s advance by k increments at the admission
time.

Byte rule
---------

The byte GCRA is charged when parse knows the length:
TAT_b = max(TAT_b, t) + units x T_b at the time t the charge is applied, so
idle time is never credited.

Until its charge arrives, an admitted command is counted as a maximum
transfer (2048 units, 1 MB). With u admitted commands not yet charged, the
(u+1)-th may be admitted when max(TAT_b, t) + u x 2048 x T_b - tau_b <= t.
Each group keeps u (admissions add k, every charge subtracts one, also the
zero-unit charges of commands without data). A single busy queue is
therefore not held to one command per host round trip, and the overshoot is
at most one maximum transfer for each uncharged command.

The reservation u x 2048 x T_b needs no multiplier. The pipeline computes
u x T_b with a spare ``okn_gcra`` started from zero state, and shifts it by
11. When the reservation alone exceeds tau_b the byte contract is blocked
until a charge arrives, whatever the time.

Update pipeline
---------------

One operation per cycle enters the pipeline. Per group we keep in flops a
pending admission (count and time), the sum of the charges that arrived
(count and units), a pending refresh and an in-flight bit. A group with any
of these and nothing in flight is picked from a rotating start, and its
operation carries all of them at once. Charges that arrive while their group
is in flight are summed and applied together at the next issue, so a charge
burst never backs up. Operations to one group are serialized, so no update
is lost and no stage needs a bypass.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - pick a group, read its parameter RAMs and state RAM
   * - 1
     - replace never-written parameters by zero and a cleared state by the
       current time, update u
   * - 2 to 6
     - four ``okn_gcra`` instances: TAT_p, TAT_s (k increments), TAT_b
       (charged units) and u x T_b
   * - 7
     - state write-back, reservation and blocked flag
   * - 8 to 13
     - release times, the latest of them, and the slack of each contract
   * - 14 to 17
     - restoring division of each slack by its increment, one bit a stage
   * - 18
     - the allowance is the minimum over the contracts, verdict flops written

No stage holds more than one 32-bit add or compare. Each 48-bit add,
subtract or compare is split at bit 24 over two stages, and every product is
a carry-save chain followed by a split add. The time-ahead adders for the
open compare and the allowance are split at bit 20.

From an admission to the first cycle the arbiter can see the group open
again takes 23 cycles when the group has nothing else in flight, and up to
21 more when a charge operation of the same group is in flight. A
backlogged group with tau = 0 keeps its exact rate when T is at least 46
cycles (over 12 million commands a second per group). A larger tau covers
shorter increments through the allowance.

A zero limit with a fractional increment loses the fraction at each
admission, because admissions fall on whole cycles and TAT restarts from
the admission time. A limit of one cycle (256) avoids this.

Scrub and controller reset
--------------------------

A sweep raises a refresh for one group every 2^13 cycles, so every group
passes through the pipeline at least once in 2^19 cycles, half the required
2^20. An operation with nothing to charge still applies
TAT = max(TAT, t), which moves a TAT that lies behind the counter up to it
and changes no verdict. Comparisons therefore stay within half of the 40-bit
range however long a group is idle.

``ctrl_all_clear`` flushes the pipeline, drops pending admissions and
charges, and marks every group's state as cleared, so its TATs restart at
the time of its next operation and u is zero. Parameters are kept. Every
group is closed and refreshed, and it reopens about 90 cycles later with
64 groups. ``rst_n`` also clears the parameters, so every group is open with
an allowance of 8.

Assertions
----------

``okn_regulator_chk`` is bound into ``okn_regulator``. It checks that an
admission counts 1 to 8 commands, was allowed by the verdict the arbiter saw
``REG_VERDICT_LEAD`` cycles earlier, and does not hit a group whose previous
admission is still in the pipeline. It also checks that every admission
conformed to both command GCRAs at its own time, that the allowance is 0
exactly when the group is closed, that the charge sums never saturate, and
that no group has two operations in flight. ``okn_gcra_chk`` checks the
primitive's latency, that a policed late arrival keeps its TAT and that an
updated TAT is never behind the arrival.

Verification
------------

The GCRA unit test drives ``okn_gcra`` with arrivals every Ti < Tc. With a
zero limit every other arrival fails. With a limit tau, the arrival k + d
after one that found TAT behind it fails exactly when d x Ti < d x Tc - tau,
as in "Traffic Policing" (GCRA policing of CBR and VBR sources), and the
loss ratio measured over whole periods steps as 1/(d+1). The sweep runs Ti
from Tc - 0.25 to Tc - 40 cycles against Tc = 100.5 cycles and tau = 10
cycles, and across the wrap of the counter.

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
   * - dual contract, 100,019 commands, charges 50 to 400 cycles late
     - T_p 12, tau_p 24, T_s 20.5, tau_s 400
     - rate 1.00019 x 1/T_s
   * - zero limit, 20,500 commands
     - T_s 100, tau_s 0
     - rate 0.99997 x 1/T_s
   * - every charge 1,150 cycles late, ample byte rate
     - T_s 200, tau_s 0, T_b 0.05, tau_b 2000
     - rate 0.99997 x 1/T_s
   * - on/off source
     - T_p 30, T_s 120, tau_s 1000
     - longest burst 12, MBS 12
   * - mixed lengths 0 to 2048 units, charges up to 1,500 cycles late
     - T_b 4, tau_b 20,000
     - byte use 1.011 of the contract, window bound held
   * - 1 MB commands charged 20,000 to 30,000 cycles late
     - T_b 1, tau_b 3000
     - byte rule held, 158 commands
   * - idle across 2^39 (two forced jumps of the counter)
     - T_s 100 and tau_s 0, or T_p 40, T_s 100 and tau_s 600
     - rate 1.00000, burst equal to MBS, first admission at once
   * - controller reset
     - T_p 30, T_s 120, tau_s 1000
     - closed, reopened from the kept parameters, burst equal to MBS
