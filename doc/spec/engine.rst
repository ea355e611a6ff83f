Adaptation engine
=================

The adaptation engine (``mtp_adapt``) turns an aligned capture into a coefficient step. It has
two tasks. The NMSE task takes the alignment sums and gives the complex gain and the corrected
NMSE of the capture. The solve task builds the basis functions from the aligned stream,
accumulates the Gram matrix and two cross vectors in fixed point, converts them to single
precision with one shared exponent, checks the pivots and solves the regularized system by
Cholesky factorization. Everything up to the float conversion is exact, and the float part is
specified by its operations and an error bound.

Floating point
--------------

Values are IEEE 754 binary32. The engine and the coefficient manager share three pipelined
units in ``rtl/common``: ``mtp_fp_add`` (a + b, and a - b by flipping the sign of b),
``mtp_fp_mul`` (a * b) and ``mtp_fp_rsqrt`` (1/sqrt(a)), with the latencies ``FpAddLatency``,
``FpMulLatency`` and ``FpRsqrtLatency`` of the package. Each takes a new operation every clock.

* Add and multiply round to nearest, ties to even. The result is rounded as if the exponent
  range had no lower limit, and a rounded magnitude below 2^-126 is flushed to a zero of the
  result's sign. An input below 2^-126 in magnitude (a denormal) is read as a zero of its sign.
* A result too large for the format is an infinity of its sign. Any NaN input, infinity minus
  infinity and zero times infinity give the quiet NaN 0x7fc00000. The sign of an exact zero sum
  is positive, except that (-0) + (-0) is -0.
* ``rsqrt(a)`` for a positive normal a is within a relative error of 2^-22 of the exact value.
  ``rsqrt(+0)`` and ``rsqrt(-0)`` are +infinity, ``rsqrt(+inf)`` is +0, and a negative input or
  a NaN gives the quiet NaN.

The reciprocal of a positive x is ``rcp(x) = rsqrt(x) * rsqrt(x)``. No unit divides.

Integer to float conversion (``i2f``, ``mtp_fp_i2f``, latency 3) rounds a 48-bit signed
integer to nearest, ties to even, and subtracts its ``scale`` input from the exponent.
Float to integer conversion of a LUT entry (``f2i16``, ``mtp_fp_f2i16``, latency 2) rounds to nearest, ties to even, and
saturates to -32768 .. 32767, with a NaN giving 0.

Add, multiply, reciprocal square root and ``i2f`` share their last stage, ``mtp_fp_round``. It
rounds the normalized significand, checks the exponent range, packs the result and sits in
front of each unit's own result register, so it adds no clock to any latency. The reciprocal
square root is approximate anyway, so we round its ties up rather than to even.

NMSE task
---------

From the alignment result (see :doc:`align`) and the noise power register ``P_noise`` (a float):

============================== =================================================================
``fuu, fyy``                   ``i2f(suu)``, ``i2f(syy)``
``fyu``                        ``i2f(syu_re) + j i2f(syu_im)``
``G``                          ``fyu * rcp(fuu)``, the complex gain with y = G ua
``rho``                        ``|fyu|^2 * rcp(fyy * fuu)``
``r``                          ``P_noise * i2f(count) * rcp(fyy)``, the noise ratio
``nmse``                       x = ``1 - rho - r``, or 0 when that is finite and negative
``sigma``                      ``sqrt(r * (r + 2 * x) * rcp(i2f(count)))``, its standard error
============================== =================================================================

``|z|^2`` is ``re * re + im * im``. A non-finite ``nmse`` is reported as it is, and the
coefficient manager treats it as a rejected capture. The engine takes the square root as
``rcp(rsqrt(t))`` and multiplies by ``rsqrt(i2f(count))`` last, so a noise power of 0 gives a
sigma of exactly 0. A negative noise power can make the term under the root negative, and then
sigma is a NaN. The model computes the same quantities in float64, and the engine's results
must be within a relative error of 2^-16 of the model's for G, and within 2^-20 plus 2^-16 of
the model's value for nmse and sigma.

Sigma is the standard error of x that the feedback noise causes. We write the feedback as
y = s + n, with s the PA output on the feedback scale and n complex Gaussian noise of power
P per sample (``P_noise``), independent of the reference. The residual energy of the fit,
``syy - |syu|^2 / suu``, has the noise part ``2 Re(sum conj(e) * n) + (|n'|^2 - count * P)``,
where e is the part of s that the gain does not explain (energy ``x * syy``) and n' the noise
outside the direction of ua. The first term has the variance ``2 * P * x * syy`` and the second
``count * P^2``, and they are uncorrelated. Dividing by ``syy``, with ``r = P * count / syy``,
gives

``sigma^2 = (r^2 + 2 * r * x) / count``

to first order. The r^2 term is the scatter of the noise energy that the correction removes,
and ``2 r x`` is the noise that mixes with the residual of the bank. Releases 1.0 and 1.1 used
``2 r / sqrt(count)``, four times this variance at the floor (x = 0) and still more than it
below x = 1.5 r, where well adapted banks sit at 30 dB feedback SNR. ``make judge-scatter``
compares sigma with the measured noise scatter (see the verification document, section Judging
at 30 dB feedback SNR).

Basis functions
---------------

The chain's layout has an order K_b (0 to 7) per branch b and, for the cross branches 4 to 7,
the sample delay d_b and envelope delay e_b of its configuration. Memory branches 0 to 3 have
d_b = e_b = b. The coefficients are numbered branch by branch, and inside a branch by rising
power:

* memory branch b has powers k = 0 .. K_b - 1;
* cross branch b has powers k = 1 .. K_b (review case R2-3).

The total M = sum of K_b must be 1 to 24, or the job is refused before its capture. For
example, orders (5, 3, 2, 0, 2, 0, 0, 0) give M = 12, with branch 4 at indices 10 (k = 1) and
11 (k = 2).

For aligned stream beat n the basis generator keeps ua[n - 3 .. n] and forms, for each rail,

``mc[n] = min(floor(sqrt(ua_I[n]^2 + ua_Q[n]^2)), 32767)``

with the shared ``mtp_mag``, the powers ``q_0 = 32768`` and ``q_k = round(q_(k-1) * mc, 15)``,
and the basis value

``phi_(b,k)[n] = round(ua[n - d_b] * q_k[n - e_b], 15)``

for each rail. ``phi`` fits in 16 bits, and with k = 0 it equals ua[n - d_b]. This matches the
predistorter, whose LUT of branch b is indexed by mc >> 9, so the LUT entry m sits at the
magnitude r = m/64 of the same normalized scale r = mc/32768.

Gram accumulation
-----------------

Over the terms of the stream (beats with ``term`` set), the engine accumulates for all
coefficient indices i <= j

``A[i][j] = sum conj(phi_i[n]) * phi_j[n]``

and the two cross vectors

``U[i] = sum conj(phi_i[n]) * ua[n]``, ``Y[i] = sum conj(phi_i[n]) * y[n + L]``

where ``conj(a) * b = (a_I b_I + a_Q b_Q) + j (a_I b_Q - a_Q b_I)``. Every product is exact.
Each term is at most 2^31 in each part and a capture has at most 8,192 terms, so every sum is
below 2^44 in magnitude and the 48-bit signed accumulators cannot overflow. The diagonal is
real and non-negative.

Sixteen complex MAC lanes share the work. Each lane owns a fixed set of the
M(M + 1)/2 + 2M entries, and one stream beat is processed in ceil((M(M + 1)/2 + 2M) / 16)
clocks, 22 for M = 24. A capture of 2,048 samples therefore takes about 45,000 clocks.

Normalization
-------------

The shared exponent E is floor(log2 x) of the largest magnitude x among the real and imaginary
parts of every A, U and Y entry, or 0 when all are zero. Every entry is converted with ``i2f``
and scaled by 2^-E, which is exact. The scaled Gram is called A' and the vectors U' and Y'.
Scaling all three by one factor changes neither the pivot test nor the step.

Pivot test
----------

A' is factorized without regularization as A' = L L^H, column by column. For column j,

``d_j = A'[j][j] - sum over k < j of |L[j][k]|^2``

and the column passes when ``d_j >= tau * amax`` and d_j is finite and positive, where ``tau``
is ``pivot_threshold`` (a float) and ``amax`` the largest diagonal entry of A'. With
``s_j = rsqrt(d_j)``,

``L[j][j] = d_j * s_j`` and, for i > j,
``L[i][j] = (conj(A'[j][i]) - sum over k < j of L[i][k] * conj(L[j][k])) * s_j``.

A' is held as its upper triangle, so ``conj(A'[j][i])`` is the entry below the diagonal. The first column that fails ends the test, and the job is rejected with
``CausePivot``. A single tone or a silent capture fails here, because every basis column is
then a multiple of one sequence (review case DR-6). A non-finite value anywhere in the solve
is also ``CausePivot``.

Step
----

With ``g = conj(G) * rcp(|G|^2)``, the inverse gain,

``b[i] = U'[i] - g * Y'[i]``

which is the correlation of the basis with the error ``ua - y/G``. The regularized matrix
``A'' = A' + lambda * amax * I`` is factorized in the same way, with the same pivot test
against the same ``amax``, which for ``lambda >= tau`` fails only on non-finite values.
Forward substitution ``z = L^-1 b`` and back substitution ``delta = L^-H z`` give the step,
using the ``s_j`` of the factorization instead of a divide:

``z[i] = (b[i] - sum over k < i of L[i][k] z[k]) * s_i``

``delta[i] = (z[i] - sum over k > i of conj(L[k][i]) delta[k]) * s_i``

The order in which the sums are accumulated is free. The step must satisfy

``||delta - delta64|| <= 4 * M * kappa * 2^-24 * ||delta64|| + 2^-20 * ||A''^-1|| * (||U'|| + |g| * ||Y'||)``

where ``delta64`` is the float64 NumPy solution of A'' and b formed in float64 from the
engine's exact inputs A', U', Y' and G, ``kappa`` the 2-norm condition number of A'' and the
norm the Euclidean one over all real and imaginary parts (the matrix norm is the 2-norm). The
second term allows for the rounding of b in single precision, which cancels when the feedback is
nearly a scaled copy of the reference.

The factorizations keep the float pipelines busy across independent operations. Rows of one
column are independent, so the engine interleaves them and issues a new operation nearly every
clock. Both factorizations and the substitutions for M = 24 take under 25,000 clocks.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 22 42

   * - port
     - dir
     - type
     - function
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock, asynchronous active-low reset
   * - ``noise_power``, ``pivot_threshold``, ``lambda``
     - in
     - ``mtp_fp_t``
     - from the committed ``cfg.adapt``, sampled at each task start
   * - ``nmse_valid``, ``nmse_ready``, ``nmse_req``
     - in/out
     - ``mtp_align_result_t``
     - start of the NMSE task
   * - ``nmse_done``, ``nmse_result``
     - out
     - ``mtp_nmse_result_t``
     - one-clock pulse, one per accepted NMSE task
   * - ``solve_valid``, ``solve_ready``, ``solve_req``
     - in/out
     - ``mtp_solve_req_t``
     - start of the solve task, with the chain's layout and the gain G
   * - ``stream_start``, ``stream_valid``, ``stream_ready``, ``stream``, ``stream_done``
     - out/in
     - ``mtp_align_stream_t``
     - aligned stream from the alignment unit
   * - ``delta_valid``, ``delta_ready``, ``delta``
     - out/in
     - ``mtp_delta_t``
     - the step, M beats in index order, ``last`` on the final one
   * - ``solve_done``, ``solve_result``
     - out
     - ``mtp_solve_result_t``
     - one-clock pulse, one per accepted solve task, after the last delta beat or instead of
       any beat when rejected or aborted
   * - ``abort``
     - in
     - 1
     - one-clock pulse, ends the task in flight
   * - ``busy``
     - out
     - 1
     - a task is in flight

The solve task starts one stream, raises ``stream_done`` when the stream's ``last`` beat is
taken or the task is aborted, and gives no delta beat when it rejects. A layout with M outside 1 to
24 starts no stream, raises ``stream_done`` and ends the task at once with ``CausePivot``. An abort ends either
task within 200 clocks, with the done pulse and ``aborted`` set, and writes nothing. Reset ends
any task without a done pulse, and the ready outputs are low during reset.
