Decomposition engine
====================

``lm_chol`` turns every normalized, loaded Gram matrix into the upper
triangle of G^-1 with the recipe of the numerics chapter. It has 16 complex
lanes, one ``lm_sfu`` for the pivots' inverse square roots and four matrix
contexts. The lanes issue one group per cycle, and a group is one operation
in each lane for one context. The contexts take turns, so while one waits
for its inverse square root the others keep the lanes busy.

The column-ordered Cholesky with an inverse square root per pivot follows
the thesis *ASIP for Massive MIMO Systems*, Section 3.1.6 (Cholesky). Its
Section 2.2 and Section 3.3 give the inversion rates that set the
per-matrix budget.

Steps
-----

We run the three phases of the recipe as one loop over pivots. Step ``k``
of a matrix starts when ``r_k = rsqrt(d_k)`` is known. The scale group then
forms the broadcast vector ``B`` of the step::

    B[i] = U[k][i] = mul(A[k][i], r_k)        i > k
    B[i] = X[k][i] = mul(-r_k, S[k][i])       i < k
    B[k] = r_k

after which every position ``(a, b)``, ``a <= b < K``, takes exactly one
complex operation with the operands ``B[a]`` and ``B[b]``:

=================  ==========================  ===============================
Region             Operation                   Meaning
=================  ==========================  ===============================
``k < a``          ``c - B[b] conj(B[a])``     Cholesky update of A
``a <= k < b``     ``S + conj(B[b]) B[a]``     term ``k`` of ``X[b][a]``
``b <= k``         ``S + conj(B[a]) B[b]``     term ``k`` of ``G^-1[a][b]``
=================  ==========================  ===============================

The three regions cover the triangle at every step, so the wavefront of the
recipe falls out by itself. Column ``k`` of X and row ``k`` of X^H X take
their terms as soon as row ``k`` of X exists, and the last step leaves
every position with its final G^-1 value. A position starts its
accumulation from +0 at the step where it changes region (``a = k`` or
``b = k``), and every operation keeps the per-position order of the
numerics chapter. One word per position and context is therefore enough.
It holds A, then S for X, then the sum for G^-1, and ``U[k][i]`` and
``X[k][i]`` only live in ``B``.

A matrix at K = 16 needs 16 steps of 136 complex operations and 15 scale
products. Operations on an index at or beyond K are not issued, so those
positions are never written and come out as zeros.

Latencies
---------

=========================  ======  ==========================================
Path                       Cycles  Note
=========================  ======  ==========================================
``lm_fp32_fma``            5       ``FMA_LAT``, one operation per cycle
``lm_sfu`` rsqrt           32      ``SFU_LAT``, one operation per cycle
issue to FMA input         3       group register, RAM read, operand register
scale result into ``B``    8       issue plus one FMA
update written back        13      issue plus two chained FMAs
pivot check and rsqrt      14      issue of the group that writes ``d``
=========================  ======  ==========================================

Lane ownership
--------------

Lane ``l`` owns the positions with ``(a + b) mod 16 = l``. Every row and
column of the matrix then meets each lane exactly once, so the 15 scale
products of a step and the 16 positions that feed the next step each fit
into one group. Even lanes own nine positions (two of them diagonal), odd
lanes own eight.

====  ==================================================================
Lane  Positions (a, b)
====  ==================================================================
0     (0,0) (1,15) (2,14) (3,13) (4,12) (5,11) (6,10) (7,9) (8,8)
1     (0,1) (2,15) (3,14) (4,13) (5,12) (6,11) (7,10) (8,9)
2     (0,2) (1,1) (3,15) (4,14) (5,13) (6,12) (7,11) (8,10) (9,9)
3     (0,3) (1,2) (4,15) (5,14) (6,13) (7,12) (8,11) (9,10)
4     (0,4) (1,3) (2,2) (5,15) (6,14) (7,13) (8,12) (9,11) (10,10)
5     (0,5) (1,4) (2,3) (6,15) (7,14) (8,13) (9,12) (10,11)
6     (0,6) (1,5) (2,4) (3,3) (7,15) (8,14) (9,13) (10,12) (11,11)
7     (0,7) (1,6) (2,5) (3,4) (8,15) (9,14) (10,13) (11,12)
8     (0,8) (1,7) (2,6) (3,5) (4,4) (9,15) (10,14) (11,13) (12,12)
9     (0,9) (1,8) (2,7) (3,6) (4,5) (10,15) (11,14) (12,13)
10    (0,10) (1,9) (2,8) (3,7) (4,6) (5,5) (11,15) (12,14) (13,13)
11    (0,11) (1,10) (2,9) (3,8) (4,7) (5,6) (12,15) (13,14)
12    (0,12) (1,11) (2,10) (3,9) (4,8) (5,7) (6,6) (13,15) (14,14)
13    (0,13) (1,12) (2,11) (3,10) (4,9) (5,8) (6,7) (14,15)
14    (0,14) (1,13) (2,12) (3,11) (4,10) (5,9) (6,8) (7,7) (15,15)
15    (0,15) (1,14) (2,13) (3,12) (4,11) (5,10) (6,9) (7,8)
====  ==================================================================

A lane addresses its positions by the row ``a``, which is unique within
the lane. The value ``B[i]`` of step ``k`` is produced by lane ``(k + i)
mod 16`` and stays in that lane's slot of the context's broadcast register.

Groups
------

Each attempt of a matrix is a fixed sequence of groups:

=========  ===================================================  =========
Group      Lanes                                                Count
=========  ===================================================  =========
``L0``     diagonals 0 to 7 get ``add(A[j][j], delta_r)``       1
``L1``     diagonals 8 to 15 likewise                           1
``S``      scale products of row and column ``k``, and ``r_k``  1 per step
``M1``     the 16 positions of row and column ``k + 1``         1 per step
``M2-M9``  the other positions of the lane, by row               8 per step
=========  ===================================================  =========

``L0`` writes ``d_0`` and ``M1`` of step ``k`` writes ``d_(k+1)``, so
these groups and ``S`` form the critical chain. ``M1`` also writes all the
inputs of the next scale group. Dead layers get no loading, and the
loading of attempt 0 is an add of -0, which leaves the value unchanged.
At step 0 the off-diagonal operands are read from the kept input, so only
the diagonals need a group of their own. The loaded diagonals are also
kept for the pivot checks of a retry.

Chain and schedule
------------------

Counted from the issue of ``M1`` of step ``k - 1`` at cycle 0, one pivot
of a context takes:

=======  ==================================================================
Cycle    Event
=======  ==================================================================
0        ``M1`` issued
13       ``d_k`` written
14       pivot check, rsqrt issued
45       ``S`` issued, ``r_k`` enters its FMA at 48
53       ``M1`` issued, ``B`` is complete
=======  ==================================================================

The period is 53 cycles, and ``M2`` to ``M9`` and the other contexts'
groups fill the cycles in between. A group is ready when its inputs are:
``S`` when ``r_k`` arrives in time for its operand stage, ``M1`` once
``B`` is written and 13 cycles after the context's previous group (so
every position is written before it is read again), and the others in the
next cycle. When several contexts are ready, the groups of the critical
chain (``L0``, ``S``, ``M1``) win over the others, and an older matrix
wins over a younger one.

A cycle model of this scheduler with four contexts, K = 16 and input
always available gives the following steady state, which repeats for
every context:

====================  =======  ==========================================
Event                 Cycle    Note
====================  =======  ==========================================
``L0``, ``L1``        0, 1     start of the matrix in its context
``S`` of step ``k``   45+53k   never delayed by another context
``M1`` of step ``k``  53+53k
``M9`` of step 15     856      context is free in the next cycle
====================  =======  ==========================================

A context therefore holds a matrix for 857 cycles, and four contexts
retire a matrix every 214.25 cycles, with the lanes issuing in 75 % of the
cycles. This meets the budget of 240 cycles per matrix. On the RTL
``make test-chol_throughput`` measures 214.75 cycles per matrix in steady
state over 48 matrices at K = 16, and the test fails above 240.

Storage
-------

=====================  ===========================  ======================
Store                  Size                         Where
=====================  ===========================  ======================
kept input             8 matrices, 64 bits          per lane, 128 words
working values         4 contexts, 64 bits          per lane, 64 words
output buffer          2 matrices, 64 bits          per lane, 32 words
broadcast vectors      4 x 16 x 64 bits             registers
thresholds, ``r``      4 x 16 x 32, 4 x 32 bits     registers
=====================  ===========================  ======================

The kept input has two matrices per context, so the next matrix of a
context is loaded while the current one runs. The per-lane stores are
``lm_ram_1r1w`` instances.

Order, retries and special blocks
---------------------------------

Matrices are numbered as they enter. A matrix to compute takes the next of
the eight kept-input slots, and slot ``n`` runs in context ``n mod 4``.
The last step of a matrix writes the output buffer instead of its working
values, and it may only begin after the previous matrix has begun its own
last step and while an output buffer is free. A retrying matrix therefore
holds back the ones behind it, and the inverses leave in entry order, 136
beats each, in row order.

A failed pivot check stops the attempt. The context waits until its groups
in flight are written, then starts the next attempt from the kept input
with the next loading. A failure in attempt 2 ends the matrix
with a zero inverse, ``retries = 2`` and ``failed = 1``.

The first attempt checks every pivot against the fixed value 2^-20, and
a retry against 2^-9 of the pivot's loaded diagonal. ``lm_chol_pivot``
keeps the attempt of each context itself, from its own check results. A
failed check that leaves a retry marks the context, and the first pivot
of the context's next attempt takes the mark and counts the attempt up.
Any other first pivot starts attempt 0. This works because the first pivot of a retry always comes after the failed
check that caused it, which an assertion checks. Each retry pulses
``o_retry_inc`` and each failed block ``o_fail_inc``, and a block that was
retried or failed reports its flags on the status port when it leaves.

A poisoned block runs once without pivot checks, whatever its values. A
block whose job is cancelled at its first beat, or whose job has K = 0,
takes no kept slot and no context, and leaves in order as zeros with its
token unchanged.

Such a zero block takes its retire entry at its first beat like any other
block, but the entry is marked done only when the block's last beat has
entered. It could leave earlier, because it needs none of its values, but
then its first inverse beat could reach ``lm_wbuild`` while ``lm_gram`` is
still sending the block's unloaded diagonal. Holding it keeps the rule that
every block leaves ``lm_chol`` after its whole input, which the diagonal
pairing in the microarchitecture chapter depends on. An assertion at the
ports of ``lm_chol`` checks that no block's first output beat comes before
its last input beat. A cancelled job's blocks therefore leave only once
their whole matrix has arrived, as zeros like any other zero block.
