.. ============================================================================
.. algorithm.rst
.. Receiver algorithm in the hardware DFT convention
.. ============================================================================

====================================
Kinsale-OFDM receiver: algorithm
====================================

The receiver follows *A Non-Iterative Technique for Phase Noise ICI
Mitigation in Packet-Based OFDM Systems*, Sections II and III and Appendix I.
The joint estimator finds ``Q+1`` spectral components of the phase noise and
the channel taps from the last full-pilot symbol. Every later symbol gets its
CPE from the scattered pilots, a linear phase trajectory through the CPEs,
the ``Q+1`` spectral components of that trajectory, a circular
de-convolution and a one-tap equalizer. Every formula below is written in the
single DFT convention of Section 1, and equation numbers refer to the paper.

1. Conventions
==============

1.1 Transforms and FFT output
-----------------------------

The forward transform is unnormalized and the inverse carries ``1/N``::

    F{a}_k     = sum_(n=0..N-1) a_n exp(-j 2 pi k n / N)
    F^-1{A}_n  = (1/N) sum_(k=0..N-1) A_k exp(+j 2 pi k n / N)

The FFT delivers, for the window ``y_n`` (``n = 0..N-1``) of one symbol::

    r_k = g * F{y}_k,      g = 2^(e-S)

where ``e`` (0 to 3) is the symbol's block exponent and ``S`` is fixed by
``N`` as listed below. The product ``g^2 N`` is an exact power of two and is
needed in Section 3.4.

.. list-table:: FFT scaling
   :header-rows: 1

   * - ``N``
     - ``S``
     - ``g^2 N``
   * - 64
     - 3
     - ``2^(2e)``
   * - 128
     - 4
     - ``2^(2e-1)``
   * - 256
     - 4
     - ``2^(2e)``
   * - 512
     - 5
     - ``2^(2e-1)``

Bins are used exactly as the FFT delivers them, with no rescaling. Bin and
component indices are taken modulo ``N``, and component ``q`` runs from
``-Q/2`` to ``Q/2``.

1.2 Signal model
----------------

Symbol ``m`` is numbered from the last full-pilot symbol (``m = 0``), so the
header is ``m = 1`` and data symbol ``i`` is ``m = i + 1``. Its FFT window
starts ``b`` samples before the end of the prefix, which delays the channel by
``b`` taps. With phase ``theta(n)`` over the window and channel taps
``h(t)``, ``t = 0..L+b-1``, the bins are (equation (1))::

    r_k = g * sum_q P_q * H_(k-q) * X_(k-q) + noise
    P_q = (1/N) sum_n exp(j theta(n)) exp(-j 2 pi q n / N)
    H_k = sum_t h(t) exp(-j 2 pi k t / N)

``X_k`` is the value sent on subcarrier ``k``. The transmitter's scaling
and the receive gain are absorbed into ``h``. Components ``P_q`` for
``|q| > Q/2`` are neglected by the receiver.

1.3 Where the factors cancel
----------------------------

The scale factors of the convention are handled as listed below.

.. list-table:: Scale factors
   :header-rows: 1

   * - Factor
     - Treatment
   * - ``g`` of the full-pilot symbol
     - Scales ``M`` by ``g^2``, which the homogeneous solve of Section 3.5
       cancels. ``h``, ``H_k`` and the pilot coefficients keep it.
   * - ``g`` of a later symbol
     - Does not change the CPE angle. The equalizer multiplies by
       ``2^(e_0 - e_m)`` (Section 5).
   * - ``Ex = |x_k|^2``
     - Equal to 1 for the full-pilot table, so every ``1/Ex`` below is a no-op
       in hardware. It is kept in the formulas for reference to the paper.
   * - ``1/N`` of the inverse DFT
     - Carried by the projections ``V_q``, compensated by the factor ``N`` on
       the second sum of ``M``.
   * - ``1/N`` of ``P_q``
     - Absorbed into the one-half factor of each trajectory segment
       (Section 4.3).

2. Synchronization
==================

The algorithm assumes that timing and CFO are removed before the FFT. The CFO
estimate must come from the lag-16 autocorrelation of the short training
summed over at least 512 samples received after the gain has settled::

    cfo = arg( sum_n conj(u_n) u_(n+16) ) / (2 pi 16)   cycles per sample

The cross-correlation against the 64-sample reference then refines this
estimate and sets the timing. The CFO is never taken from the cross-correlation
alone, because at ``N = 512`` with 20 kHz phase noise a 64-sample correlation
leaves a residual CFO that is a large part of the subcarrier spacing.

3. Joint estimator
==================

3.1 Full-pilot symbol
---------------------

Every one of the ``N`` subcarriers of a full-pilot symbol carries the QPSK
value ``x_k = (+-1 +-j)/sqrt(2)`` of the full-pilot table, so
``conj(x_k) x_k = Ex = 1`` on every bin. This is what equations (5) and (6)
need. When a packet has two full-pilot symbols, only the last is used. Its
bins are ``r_k`` and its window samples ``y_n`` in this section.

3.2 Shifted pilot products
--------------------------

For each ``q`` from ``-Q/2`` to ``Q/2``::

    s_q(k) = conj(x_k) * r_((k+q) mod N),   k = 0..N-1

With a QPSK table, each product is a sign change and a swap of ``r``.

3.3 Projections
---------------

The projection window holds ``L' = L + b`` taps from tap ``t0``. The
estimator places ``t0`` between -16 and +16 on the powers of the unshifted
taps ``|V_0(t)|^2``, by the rule of *Kinsale-OFDM receiver: interface*,
Section 8.2. Taps are taken modulo ``N``, so a window that starts before tap
0 holds the last taps of the inverse DFT. The projections are the inverse
DFT of each product on the window taps, each at its own index::

    V_q(t) = (1/N) sum_k s_q(k) exp(+j 2 pi k t / N),   t = t0..t0+L'-1

The FFT window is not moved, and the bins carry no ramp. A ramp on ``s_q``
would turn each product by an angle that depends on ``q``, while the first
sum of Section 3.4 comes from the window samples, so the two sums of the
matrix would no longer describe the same products.

3.4 Matrix
----------

The ``(Q+1) x (Q+1)`` Hermitian matrix is the out-of-window energy of
equation (6), indexed by ``a, b`` from ``-Q/2`` to ``Q/2`` (in this section
``b`` is an index, not the back-off)::

    M_ab = sum_k conj(s_a(k)) s_b(k)  -  N sum_(t=t0..t0+L'-1) conj(V_a(t)) V_b(t)

The factor ``N`` on the second sum comes from the ``1/N`` in ``V_q``. For a
vector ``p`` of components, ``sum_ab p_a M_ab conj(p_b)`` is the energy of
``sum_q conj(p_q) s_q(k)`` outside the window.

Because ``|x_k|^2 = Ex`` on every bin, the first sum depends only on the lag
``b - a`` and equals ``Ex`` times the circular autocorrelation of ``r``. That
autocorrelation is ``N`` times the DFT of the power profile of the window
samples, so the first sum can be accumulated in the time domain as the
samples enter the FFT::

    sum_k conj(s_a(k)) s_b(k) = Ex * sum_k conj(r_k) r_(k+b-a)
                              = Ex * g^2 N * sum_n |y_n|^2 exp(-j 2 pi (b-a) n / N)

The factor ``g^2 N`` is the shift of Section 1.1, applied once ``e`` is known.
Only lags 1 to ``Q`` are accumulated, because the profile is real and lag
``-d`` is the conjugate of lag ``d``. The first sum does not depend on
``t0``.

3.5 Phase-noise components
--------------------------

Equation (8) constrains ``Re(p_0) = 1`` and Proposition 2.1 gives its
stationary point in closed form, equations (9) and (10). Because ``M`` is
positive semidefinite, that point is the minimum of the out-of-window energy.
Writing ``pbar = conj(p)``, the stationary condition is
``M pbar = mu u_0`` with ``mu`` real and ``u_0`` the unit vector of the centre
component. The centre entry of ``M^-1 u_0`` is real, so Proposition 2.1's
solution has ``Im(p_0) = 0`` and ``p_0 = 1``.

The receiver therefore fixes the centre at one and solves the ``Q``-sized
Hermitian system of the off-centre components::

    M_rr pbar_r = -m_r0,      pbar_q = conj(p_q)

``M_rr`` is ``M`` without the centre row and column, and ``m_r0`` is the
centre column without its centre entry. The unknowns are the conjugated
components, which is the form the channel taps of Section 3.6 use. The solution
equals Proposition 2.1's, since both are real multiples of ``M^-1 u_0`` and
the constraint fixes the multiple. The reduced form never divides by the
centre diagonal ``M_00``, which falls to the noise floor at high SNR with
little phase noise and makes ``M`` itself nearly singular. ``M_00`` is not
needed at all. With ``Q = 0`` the vector is ``p = [1]`` and no matrix is
built.

3.6 Channel
-----------

The channel taps reuse the projections (equation (5)), and their DFT, with
every tap at its own index, is the frequency response::

    h(t) = (1/Ex) sum_q pbar_q V_q(t),      t = t0..t0+L'-1
    H_k  = sum_(t=t0..t0+L'-1) h(t) exp(-j 2 pi k t / N)

A tap before tap 0 therefore turns ``H_k`` by its own negative delay. If the
taps were indexed from 0 instead, ``H_k`` would carry an extra
``exp(-j 2 pi k t0 / N)``, half a turn near ``k = 64`` at ``N = 512`` for
``t0 = -4``.
``H_k`` includes the gain ``g`` of the full-pilot symbol and its CPE. The
CPE of the full-pilot symbol is therefore the zero of every later angle.

3.7 Pilot coefficients, reciprocals and CSI
-------------------------------------------

For each scattered pilot ``k`` with pilot value ``x_k``, the CPE coefficient
is ``c_k = conj(H_k x_k)``. For every occupied subcarrier the estimator
writes ``1/H_k`` and the CSI weight::

    w_k = |H_k|^2 / E_h,       E_h = sum_(t=t0..t0+L'-1) |h(t)|^2

``E_h`` is the mean of ``|H_k|^2`` over all ``N`` bins (Parseval), so it is
known from the taps before the first ``H_k`` is formed and no second pass is
needed.

4. CPE and trajectory
=====================

4.1 CPE
-------

The CPE of the header or a data symbol ``m`` is taken from its bins
``r_m,k`` at the scattered pilots (equation (12))::

    phi'_m = arg( sum_(k in pilots) r_m,k c_k )

The positive denominator of (12) does not change the angle and is dropped.
The angle is unwrapped against the previous CPE of the packet::

    phi_m = phi_(m-1) + wrap(phi'_m - phi_(m-1)),    wrap into [-pi, pi)

with ``phi_0 = 0`` at the last full-pilot symbol.

4.2 Trajectory
--------------

Each CPE is placed at sample ``N/2`` of its symbol's window, and consecutive
midpoints are ``T = N + C`` samples apart. The phase steps are::

    d_prev = (phi_m - phi_(m-1)) / T
    d_next = (phi_(m+1) - phi_m) / T

``1/T`` is ``8/9`` (``C = N/8``) or ``4/5`` (``C = N/4``) followed by a shift
by ``log2 N``. Inside the window of symbol ``m`` the trajectory is::

    theta(n) = phi_m + d_prev (n - N/2),    0   <= n < N/2
    theta(n) = phi_m + d_2    (n - N/2),    N/2 <= n < N

where ``d_2`` depends on the build and the symbol as listed below.

.. list-table:: Second-half slope
   :header-rows: 1

   * - Build and symbol
     - ``d_2``
   * - No-buffer build, every symbol
     - 0
   * - Buffered build, header and every data symbol but the last
     - ``d_next``
   * - Buffered build, last data symbol
     - 0

In the buffered build the trajectory of a data symbol is formed only once the
packet's data-symbol count is known, so that the last symbol never
interpolates towards whatever follows the packet. The header always has a
successor, because a zero count is a header error. For the header, the
previous midpoint is that of the last full-pilot symbol.

As weights on the CPEs, ``theta(n) = w_prev phi_(m-1) + w_cur phi_m +
w_next phi_(m+1)`` with the weights below, which follow equation (15) and sum
to one for every ``n``. At ``n = N/2`` the trajectory equals ``phi_m``.

.. list-table:: Interpolation weights
   :header-rows: 1

   * - Samples
     - ``w_prev``
     - ``w_cur``
     - ``w_next``
   * - ``0 <= n < N/2``
     - ``(N/2 - n)/T``
     - ``1 - (N/2 - n)/T``
     - 0
   * - ``N/2 <= n < N``, ``d_2 = 0``
     - 0
     - 1
     - 0
   * - ``N/2 <= n < N``, ``d_2 = d_next``
     - 0
     - ``1 - (n - N/2)/T``
     - ``(n - N/2)/T``

4.3 Spectral components
-----------------------

The components of the trajectory use the same convention as ``P_q`` in
Section 1.2::

    Phat_q = (1/N) sum_n exp(j theta(n)) exp(-j 2 pi q n / N)

Each half is a linear-phase segment of ``N/2`` samples, so it sums in closed
form. With ``d_1 = d_prev`` and segment centres ``n_1 = N/4 - 1/2`` and
``n_2 = 3N/4 - 1/2``::

    Phat_q = (1/2) sum_(i=1,2) D(w_i) exp(j psi_i)
    w_i    = d_i - 2 pi q / N
    psi_i  = theta(n_i) - 2 pi q n_i / N
    D(w)   = prod_(l=0..log2(N/2)-1) cos(w 2^(l-1))

``theta(n_i)`` is the segment's line evaluated at the half-sample centre,
``theta(n_1) = phi_m - d_1 (N/4 + 1/2)`` and
``theta(n_2) = phi_m + d_2 (N/4 - 1/2)``. ``D(w)`` is the Dirichlet kernel
``sin(N w / 4) / ((N/2) sin(w / 2))`` written as a product of cosines, so its
arguments are exact binary multiples of one phase. The closed form equals the
direct DFT of ``exp(j theta(n))``. Without phase noise it gives
``Phat_0 = 1`` and ``Phat_q = 0`` otherwise.

5. De-convolution and equalizer
===============================

The symbol is de-convolved by the conjugated components (equation (16), with
the index sign that follows from the definition of ``P_q``)::

    z_k = sum_q conj(Phat_q) r_((k+q) mod N)

The sum runs over all ``N`` bins, nulls included. The equalized value of each
data and pilot subcarrier is::

    xhat_k = 2^(e_0 - e_m) z_k / H_k

where ``e_0`` and ``e_m`` are the block exponents of the last full-pilot
symbol and of symbol ``m``. The CSI weight ``w_k`` goes with it to the
demapper. With ``Q = 0`` the de-convolution is a rotation by ``-phi_m``
scaled by ``|Phat_0|``.

6. Asymptotic SINR
==================

The paper gives the phase-noise-limited SINR of two receivers with a perfect
channel. The conventional receiver removes only the CPE (equations (17) and
(18)). The buffered receiver de-convolves with the linear trajectory through the
previous, current and next CPEs (equations (21) and (22)). As the SNR grows::

    gamma_conv   ~ 3 / (pi beta N Ts) - 1                              (18)
    gamma_buf    ~ 9 / ((1 + 2/|P| + C/N) pi beta N Ts)                (22)

The parameters are listed below.

.. list-table:: SINR parameters
   :header-rows: 1

   * - Symbol
     - Meaning
   * - ``beta``
     - Two-sided 3-dB bandwidth of the Wiener phase noise
   * - ``Ts``
     - Sample period, ``1/384 MHz``. The phase increment per sample has
       variance ``2 pi beta Ts``.
   * - ``N``, ``C``
     - Symbol size and prefix length
   * - ``|P|``
     - Number of scattered pilots

The model is checked against (18) by ``make test-model`` and against (22)
by ``make test-model-buffered-asymptotic``, within 1 dB each. The CPE-only
receiver, which is the receiver that (18) describes, and the no-buffer build
land within a few tenths of a dB of (18). The buffered build lands about
3.3 dB below (22), for the reason given in Section 6.1. The figure (22)
remains the target, and the gap is a listed known issue.

6.1 Interpolation residual
--------------------------

Appendix III of the paper splits the residual phase noise of the buffered
receiver (36) into an interpolation term and a CPE estimation term, and
(38) gives the interpolation term as ``pi beta (N + C) Ts / 9``. Recomputing
that term does not reproduce it.

The phase is taken as a Wiener process whose increment per sample has
variance ``sigma^2 = 2 pi beta Ts``. Each CPE is the mean phase over its
symbol's window, and the trajectory is the straight line through two
consecutive CPEs placed at the window midpoints, ``N + C`` samples apart.
The mean squared difference between the phase and the line, over the
``N + C`` samples from one midpoint to the next (the region of (36)), is in
the limit of large ``N``::

    e_int = sigma^2 (37 N^3 + 104 N^2 C + 112 N C^2 + 48 C^3) / (288 (N + C)^2)

The term of (38) is ``sigma^2 (N + C) / 18``. The exact residual is 553/243
(2.276) times that term at ``C = N/8`` and 283/125 (2.264) times at
``C = N/4``. The paper's own approximations do not lead to (38) either.
With the inverse autocorrelation (30), the cross-correlations (32) and (34)
and the linear interpolator ``G_L`` of (35), each sample at a distance ``x``
from the first midpoint contributes ``sigma^2 x (N + C - x) / (N + C)`` to
(37). The mean over the region is ``sigma^2 (N + C) / 6``, which is
``pi beta (N + C) Ts / 3`` and three times the term of (38).

``make test-model`` evaluates ``e_int`` against the same mean formed from
the covariance of the sampled Wiener process, at every ``N`` and both
prefixes, and requires a relative difference below ``10^-3``. The model's
second-order SINR for each build uses the same covariance over the window
samples of the symbol, with the pilot error of (39) added, and the
simulated receivers must lie within 0.5 dB of it.

6.2 Measured SINR
-----------------

The post-equalizer SINR of a packet is measured over the data subcarriers of
its data symbols, with every subcarrier weighted by its CSI weight::

    SINR = sum w_k |X_k|^2 / sum w_k |xhat_k - X_k|^2

The weight keeps a few deep fades, which the demapper discounts in the same
way, from setting the figure. On a flat channel it is the plain ratio. A
figure over several packets is the mean of the per-packet values in dB.

7. Dynamic range
================

The algorithm needs range or precision at the points below. The formats
themselves are given in ``interface.rst``.

.. list-table:: Range and precision
   :header-rows: 1

   * - Quantity
     - Need
   * - Power-profile sums and ``sum_t conj(V_a) V_b``
     - Sum ``N`` and ``L'`` terms at ``N = 512``. The off-centre entries
       ``m_r0`` are small differences of the two sums of Section 3.4, so both
       must be exact to well below the phase-noise energy of the symbol.
   * - ``M_rr``
     - Well conditioned (about ``1 - L'/N`` times the symbol energy on the
       diagonal), so a fixed-point LDL solve with the reciprocal unit is
       enough.
   * - ``1/H_k``
     - Grows without bound in a fade, hence the mantissa and shift form.
   * - ``w_k``
     - Ranges from near zero to several times one on a frequency-selective
       channel.
   * - ``D(w)``
     - A product of up to eight cosines, each close to one for small ``q``.
       Rounding accumulates over the factors.
   * - Unwrapped ``phi_m``
     - Grows without bound over a long packet. Only the differences
       ``phi_m - phi_(m-1)`` and the wrapped phasor angles are needed, so a
       binary angle that wraps is sufficient.
