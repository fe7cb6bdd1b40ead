Collision analysis of the correction search
===========================================

The correction search flips candidate masks in the 512 data bits of a line and
accepts a candidate of data weight j when its computed tag lies within a tag
distance of w - j of the stored tag, where w is the weight limit of the job
(``doc/interface.rst``, Correction search). Bits flipped in the stored tag are
thereby covered without testing tag masks one by one. This page bounds the
chance that a wrong candidate is accepted, extending the collision analysis of
the "MAC-based Rowhammer mitigation" thesis (Section 6.2 and its subsection on
silent data corruption) to this tolerance.

Assumption
----------

For each candidate other than the true line, the computed tag is taken as a
uniform 64-bit value, independent of the stored tag and of the other
candidates. This is the random-tag assumption of the thesis's analysis. The
attacker cannot read tags or keys (thesis, Section 3.3), so a flip pattern
cannot be chosen to meet a given tag. In the construction used here two
candidates that differ only inside one block give different sums S, because each
E_i is a permutation of its input, and candidates that differ in several blocks
give the same S with a probability near 2^-128, which is neglected below.

Acceptance of one candidate
---------------------------

Following the thesis's neighbourhood count (Section 6.2, mixed errors), the
number of 64-bit tags at distance exactly d from the stored tag is C(64, d). A
wrong candidate of data weight j is therefore accepted with probability

.. math::

   p_j(w) = \frac{1}{2^{64}} \sum_{d=0}^{w-j} \binom{64}{d}

and the search tests C(512, j) candidates of weight j (thesis, Section 6.2,
data-only errors).

================  ===============  ===============  ===============  ===============
Tag distance      w - j = 0        w - j = 1        w - j = 2        w - j = 3
================  ===============  ===============  ===============  ===============
Accepted tags     1                65               2,081            43,745
p_j(w)            5.421e-20        3.524e-18        1.128e-16        2.371e-15
================  ===============  ===============  ===============  ===============

False-acceptance bound
----------------------

The expected number of wrong candidates accepted in one search is at most

.. math::

   E(w) = \sum_{j=0}^{w} \binom{512}{j}\, p_j(w)
        = \frac{1}{2^{64}} \sum_{j=0}^{w} \binom{512}{j}
          \sum_{d=0}^{w-j} \binom{64}{d}
        = \frac{1}{2^{64}} \sum_{k=0}^{w} \binom{576}{k}

where the last form follows from Vandermonde's identity. By the union bound,
E(w) also bounds the probability that at least one wrong candidate is accepted.
The count in the last form is the number of flip masks of weight up to w over
all 576 data and tag bits, which is the search space of the thesis's
software correction (Section 6.3). The tolerant search thus gives the same
protection as a search over data and tag bits together, while testing only the
data masks.

=====  ====================  ====================  ==========  ===========
w      Candidates tested     Accepted patterns     E(w)        log2 E(w)
=====  ====================  ====================  ==========  ===========
1      513                   577                   3.128e-17   -54.83
2      131,329               166,177               9.008e-15   -46.66
3      22,370,049            31,850,977            1.727e-12   -39.08
=====  ====================  ====================  ==========  ===========

The terms of E(w) by data weight show that the masks of the highest data weight,
accepted only at tag distance 0, contribute most.

=====  ==========  ==========  ==========  ==========
w      j = 0       j = 1       j = 2       j = 3
=====  ==========  ==========  ==========  ==========
1      3.524e-18   2.776e-17
2      1.128e-16   1.804e-15   7.092e-15
3      2.371e-15   5.776e-14   4.610e-13   1.206e-12
=====  ==========  ==========  ==========  ==========

The exact probability of at least one false acceptance,
1 - prod_j (1 - p_j(w))^C(512, j), agrees with E(w) to the four digits shown,
because E(w) is far below one. The values were computed in Python with exact
binomial coefficients:

.. code-block:: python

   from math import comb

   def accept_prob(distance):
       return sum(comb(64, d) for d in range(distance + 1)) / 2**64

   for limit in (1, 2, 3):
       bound = sum(comb(512, j) * accept_prob(limit - j) for j in range(limit + 1))
       print(limit, bound)

Meaning for the results
-----------------------

When the true error lies within the limit, that is j data flips and d tag flips
with j + d at most w, the true candidate is always accepted. A wrong candidate
accepted beside it makes the result AMBIGUOUS and nothing is written, so a wrong
FIXED cannot occur. The bound E(w) is then the chance that a correctable line is
reported AMBIGUOUS instead of FIXED.

When the true error lies beyond the limit, the true candidate is not among those
tested. A wrong FIXED, which writes back wrong data with a valid tag and is the
silent data corruption of the thesis (Section 6.2.1), needs exactly one wrong
acceptance, so its probability per search is at most E(w). For w = 3 this is
one wrong correction in about 5.8 x 10^11 searches of uncorrectable lines, and
for w = 2 one in about 1.1 x 10^14. Two or more wrong acceptances give
AMBIGUOUS, with a probability below E(w)^2 / 2.

The search covers all masks up to the limit and does not stop at the first
acceptance, so a second acceptance is not missed. The bound is per
search. Firmware that runs many searches multiplies it by their number, and a
weight limit of 3 costs a factor of about 190 in this bound over a limit of 2.
