Burst demodulator algorithm
===========================

This chapter defines the waveform that the burst demodulator ``fk_demod``
receives and its arithmetic bit for bit. The C model (``model/fk_dm_model.c``)
implements it directly, and the RTL must produce the same detector values,
correlations, decisions, NCO words, loop states and metrics for every input
sample. Integers are two's complement. ``x >> s`` is an arithmetic shift
right, which rounds toward minus infinity, and sat_w(x) clamps x to
-(2^(w-1) - 1) to 2^(w-1) - 1. The clamp is symmetric so that a sign change
(by p, the cover or a Hadamard row) never needs another bit. Products and sums
are exact unless a rule truncates them.

The demodulator finds a burst by the differential correlation of its repeated
preamble, takes the timing phase, the frequency offset and the carrier phase
from the detector, pulls in a timing loop and a carrier loop on the known
preamble, measures the signal amplitude and the noise, and finds the
start-of-frame marker. It then despreads every payload symbol by the PN cover,
correlates it with the 64 Hadamard rows and scales the real parts into the
metrics of the gf64 decoder.

Parameters and formats
----------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Value or format
   * - Preamble p
     - 64 chips, chip k is -1 where bit k of 0x0FBB19AA1852D068 is set and +1
       otherwise
   * - Cover s
     - LFSR b(n + 17) = b(n + 14) xor b(n), b(0) to b(16) all 1, chip
       s_n = 1 - 2 b(n) for payload chip n
   * - Matched filter
     - 15 taps, h(0) to h(7) = 127, 70, -10, -16, 7, 3, -3, 1, h(-k) = h(k),
       output y 10 bits, look-ahead 7 input samples
   * - Detector words
     - correlation C 16 bits, Cq 12 bits, product Dq 20 bits, sum S 24 bits,
       energy E 30 bits unsigned
   * - THRESH
     - 16 bits unsigned, T = THRESH / 2^16, default 2800
   * - R (PRE_REPS)
     - 6 bits, default 32, at least K_det + P + K_a + 10
   * - K_det, P, K_a (DET_REPS, PULL_REPS, AMP_REPS)
     - 4 bits each, 1 to 15, defaults 8, 6 and 8
   * - Signal test S
     - S^2 = 64 / 16 (S = 2)
   * - Timing NCO
     - tau, sample index with 24 fraction bits, rate nu 16 bits signed
       (2^-24 samples a chip), mu 8 bits
   * - Carrier NCO
     - phase 24 bits (2^-24 cycle), frequency F 18 bits signed
       (2^-24 cycles a chip)
   * - Sine and cosine
     - 1,024 points a cycle, 12 bits signed, amplitude 2047
   * - Chip words
     - on-time and half-chip samples, 11 bits after interpolation and after
       derotation
   * - Correlations c(a)
     - 17 bits, 64 rows, Sylvester Hadamard order
   * - CORDIC
     - vectoring, 16 iterations, angle 16 bits signed (2^-16 cycle)
   * - Timing scale U
     - 24 bits unsigned, from the detector sum once a burst
   * - Timing error
     - 16 bits signed, about 3,300 for one sample of timing error
   * - Loop gains
     - eight gains, each a 4-bit mantissa m and a 5-bit shift s, gain
       m / 2^s, m = 0 disables (defaults in Loop filters)
   * - G
     - 16 bits unsigned, G = value / 2^20
   * - FREQ_EST (status)
     - 16 bits signed, the angle theta of the detector sum, frequency offset
       theta / 2^22 cycles a chip
   * - AMPLITUDE (status)
     - A_q, 22 bits unsigned
   * - NOISE_SUM (status)
     - S_v >> 10, 32 bits unsigned
   * - GAIN (status)
     - G_q, 16 bits unsigned

Waveform
--------

Chips are BPSK with values +1 and -1. A burst is R repetitions of the preamble
p, the marker (two repetitions of -p) and N payload symbols of 64 chips, sent
back to back. Chip k of payload symbol j carries the code symbol x_j as ::

    d = W(x_j, k) s_(64 j + k)

where W(a, k) = (-1)^popcount(a and k) is row a of the 64 x 64 Sylvester
Hadamard matrix in natural order and s_n is the cover chip of payload chip n.
The cover LFSR restarts at the first payload chip and runs across symbols.
The first 17 cover chips are -1.

The chip pulse is a root-raised cosine with roll-off 0.35 and unit energy. The
complex baseband input is ::

    r(t) = exp(j (2 pi f t + phi)) sum over i of d_i g(t - i) + n(t)

with t in chips from the centre of the burst's first chip, carrier offset f in
cycles a chip (within +/-0.004), carrier phase phi and complex white Gaussian
noise n. Input sample m is taken at t_m = (m - m_0) (1 + e) / 2, where m_0 is
the sample time of the first chip's centre, which has any fractional part,
and e is the sample clock offset (within +/-1e-4). Nominally there are two
samples a chip.

The input is 12-bit I and 12-bit Q. The front end's AGC holds the total RMS of
the complex samples between 1/16 and 1/4 of full scale (128 to 512 LSB). Chip
Ec/N0 runs from the operating point (about -10 dB) to +10 dB.

Front end
---------

Filtered sample y_n is centred on input sample n and is computed when input
sample n + 7 is taken::

    y_n = sat_10((sum over k = -7 to 7 of h(k) x_(n + k) + 256) >> 9)

for the real and the imaginary part alike. The taps are
h(k) = round(127 g(k/2) / g(0)) for the unit-energy pulse g, truncated to the
15 taps within 3.5 chips. Input samples before the first one after a restart
count as zero, and a sample that the restart finds still in the filter or
the detector gives no output. The gain is chosen so that noise alone at the
lowest input level gives y an RMS of about 29 LSB in each part, and a burst at
+10 dB and the highest level stays below the clamp.

Preamble detector
-----------------

The detector runs on every filtered sample, in every state. Filtered sample n
is counted from 0 after the restart that reset or a rising CTRL enable causes.
Values at negative indices are zero.

Correlation with the preamble over the 64-chip window that ends at n, with
taps two samples apart::

    C_n = sum over k = 0 to 63 of p_k y_(n - 126 + 2 k)
    Cq_n = sat_12((C_n + 8) >> 4)

Differential product with the window one repetition (128 samples) earlier::

    D_n = Cq_n conj(Cq_(n-128))
    Dq_n = (D_n + 8) >> 4

Real and imaginary parts are rounded separately. The sum over the last K_det
repetitions at the same sample phase is ::

    S_n = sum over j = 0 to K_det - 1 of Dq_(n - 128 j)

and is kept as S_n = S_(n-128) + Dq_n - Dq_(n - 128 K_det), which is exact
because every term is an integer. After a received burst the sum is cleared
(see Burst sequence). It then takes only the products Dq_m with m > n_e +
251, both of whose correlation windows lie after the last chip of the
burst that ended at n_e, or with m > n_e after an end inside a preamble, and
Dq_n, S_(n-128) and Dq_(n - 128 K_det) count as zero where their sample is
not past that bound.
The energy covers the same K_det repetitions::

    E_n = sum over k = 0 to 64 K_det - 1 of |y_(n - 2 k)|^2

with abs(y)^2 = Re(y)^2 + Im(y)^2, kept as E_n = E_(n-2) + abs(y_n)^2 -
abs(y_(n - 128 K_det))^2. An energy over one repetition alone fell at the end of a
strong burst while the sum still held the payload, and the ratio crossed.

Held energy. The threshold test uses the larger of E_n and the energy of the
same parity at the start of the block of 128 samples four blocks before that
of n::

    m = 128 (floor(n / 128) - 4) + (n mod 2)
    H_n = max(E_n, E_m),  E_m = 0 for m < 0

After an end that does not clear the sum (see Burst sequence), the sum
keeps its last products for 128 (K_det + 1) samples while the energy loses the same repetitions. Once two or three of
them are left, the sum has the spread of a sum of that many terms rather than
K_det, and with E_n alone a strong burst followed by weaker input was
detected again 406 to 995 samples after its end (test ``late_detect``, every
strong burst drawn). A weaker burst that began in that time was taken at the
phase of the old products and failed the signal test. H keeps the energy of
the strong burst for 512 to 638 samples more. Under a steady level E_m exceeds
E_n only by the fluctuation of the energy.

Threshold test. For a noiseless preamble at the right phase 64 abs(S_n) / E_n is
1. The test compares that ratio with T = THRESH / 2^16 without a divide::

    M_n = (THRESH H_n) >> 22
    crossing at n when Re(S_n)^2 + Im(S_n)^2 > M_n^2

The strict comparison keeps an input of zeros from crossing. A crossing counts
only in SEARCH and only when n >= 128 (K_det + 1), so that the sums are full.
After a burst it counts from the filtered sample after the one that
completed the burst's last chip (see Burst sequence).

Peak pick. The first crossing sample n_0 opens a window of 128 samples,
n_0 to n_0 + 127. The peak n* is the sample of the window with the largest
Re(S_n)^2 + Im(S_n)^2, the earliest one on a tie. The window ends the search
whatever the values after the crossing are. The peak gives the timing phase to
half a chip and the end of a repetition: the window of C_(n*) ends at the last
chip of a preamble repetition.

Configuration (R, P, K_a, the gains, BURST_SYMS and CODE_SLOT) is taken at
the crossing sample n_0 and holds until the burst ends. K_det is the one in
force at the last restart, in the detector and in the timing scale U alike,
and THRESH is the one in force when a sample is tested.

Acquisition
-----------

The estimates are taken one repetition after the peak, at filtered sample
n* + 128, where the sum at the same phase holds one more repetition. A
crossing often comes while the sum is still filling, and the sum at the peak
alone once gave a frequency error of 0.6 rad a repetition. The CORDIC (see
CORDIC) gives:

* theta, the angle of S_(n* + 128) (full circle), and its magnitude M_S;
* psi, the angle of C_(n* + 128) (full circle).

theta is the phase that the carrier turns through in 64 chips, so the carrier
NCO's frequency word is F = sat_18(4 theta). The range +/-2^15 of theta is
+/-0.78 % of the chip rate. theta is reported as FREQ_EST.

The first correlator chip is chip 0 of repetition r = 0 (the first PULL-IN
repetition). Its on-time point is filtered sample n* + 258 moved by a quarter
sample toward the larger neighbour of the peak. With P(-1), P(0) and P(+1) the
values of Re(S)^2 + Im(S)^2 at n* - 1, n* and n* + 1::

    q = +1 if 3 P(+1) - P(-1) > 2 P(0),
    otherwise q = -1 if 3 P(-1) - P(+1) > 2 P(0),
    otherwise q = 0

The tests find whether a parabola through the three values has its vertex
more than a quarter sample from n*. Without the quarter step a noisy choice
between two neighbours left up to 0.8 samples of timing error, and the pull-in
lost enough amplitude to fail the signal test. The carrier phase refers to
n* + 258, 96.5 chips after the middle of the window of C_(n* + 128), so the
carrier NCO starts at ::

    phase_0 = (256 psi + 64 F + 32 F + (F >> 1)) mod 2^24

The timing NCO starts at tau = (n* + 258) 2^24 + q 2^22 and nu = 0. The
timing scale is ::

    U = min(2^24 - 1, floor(K_det 2^30 / M_S))

and U = 2^24 - 1 when M_S is zero. abs(S) / K_det estimates the squared
amplitude of the correlation, so U normalizes the timing error to the signal
level (see Timing error).

Chip timing and interpolation
-----------------------------

tau holds the on-time point of the next chip: floor(tau / 2^24) is the filtered
sample n_k before it and mu = (tau >> 16) mod 256 the fraction in 1/256 of a
sample. The half-chip sample of chip k lies one sample later, between chips k
and k + 1, and uses the same mu.

The chip strobe of chip k comes with filtered sample n_k + 3, that is with
input sample n_k + 10, the last one that the half-chip sample needs. With the
NCO rates in their ranges every chip has its own filtered sample. After the
chip, tau advances by 2 2^24 + nu.

Both interpolators are cubic Lagrange interpolators in Farrow form on four
consecutive filtered samples (a, b, c, d). The on-time sample uses
y_(n_k - 1) to y_(n_k + 2) and the half-chip sample y_(n_k) to y_(n_k + 3).
For each part::

    d1 = -2a - 3b + 6c - d
    d2 = 3a - 6b + 3c
    d3 = -a + 3b - 3c + d
    t = 4 d3
    t = ((t mu) >> 8) + 4 d2
    t = ((t mu) >> 8) + 4 d1
    t = (t mu) >> 8
    out = sat_11(b + ((43691 t + 2^19) >> 20))

The factor 43691 / 2^20 stands for 1/24. At mu = 0 the output is b.

Carrier NCO and derotation
--------------------------

The carrier NCO holds a 24-bit phase for chip 0 of each repetition and steps by
F each chip. The on-time sample of chip k is derotated by the phase of the
chip, the half-chip sample by that phase plus F >> 1. A phase v selects table
entry i = v >> 14 of ::

    COS(i) = floor(2047 cos(2 pi i / 1024) + 0.5),  SIN(i) = COS((i - 256) mod 1024)

and the derotated sample z = r exp(-j phase) is ::

    Re z = sat_11((Re(r) COS(i) + Im(r) SIN(i) + 1024) >> 11)
    Im z = sat_11((Im(r) COS(i) - Re(r) SIN(i) + 1024) >> 11)

Symbol correlation and decision
-------------------------------

The 64 derotated on-time samples of a repetition (or symbol) are despread when
the repetition is complete, so the choice of spreading sequence is made on the
previous repetition. Repetitions before the payload are despread by p, and
payload symbol j by s_(64 j) to s_(64 j + 63)::

    u_k = cover_k z_k

The 64-point fast Hadamard transform gives ::

    c(a) = sum over k of W(a, k) u_k,  a = 0 to 63

exactly, in 17 bits (any butterfly order gives the same integers). Before the
payload the winning row is w = 0. In the payload it is the row with the
largest Re c(a), the lowest row on a tie.

Errors
------

Phase error. The CORDIC gives the angle of c(w). In PULL-IN and ESTIMATE the
sign of row 0 is known, so the full angle is used. In MARKER and PAYLOAD the
angle is folded: when Re c(w) < 0 the vector is negated first, so the marker's
inverted repetitions give no phase step. The phase error e_p is 16 bits in
2^-16 cycle.

Timing error. With d_k = W(w, k) cover_k the chip values of the winning row
and h_k the derotated half-chip sample after chip k, ::

    L - E = sum over k = 0 to 62 of (d_k - d_(k+1)) h_k
    X = Re c(w) Re(L - E) + Im c(w) Im(L - E)
    e_t = sat_16((X U) >> 33)

L - E is the difference of the late and the early correlation of the winning
row. The half-chip sample after chip 63 is not used, because the next chip is
not known in the payload. e_t is positive when the on-time points come early,
and about 3,300 for one sample of timing error at any signal level.

Loop filters
------------

Each loop is proportional and integral. PULL-IN and ESTIMATE repetitions use
the acquisition gains, MARKER repetitions and payload symbols the tracking
gains. With gain m / 2^s the
updates of one repetition are ::

    dtau   = clamp((m_tp 4096 e_t) >> s_tp, -2^23, 2^23)
    dnu    = (m_ti 4096 e_t) >> s_ti
    dphase = (m_cp 256 e_p) >> s_cp
    dF     = (m_ci 256 e_p) >> s_ci

The updates of repetition r take effect at chip 0 of repetition r + 2, because
the correlation of r is complete only during r + 1. After tau and the phase
have stepped from chip 63 of repetition r + 1 to chip 0 of r + 2::

    nu = sat_16(nu + dnu)
    F = sat_18(F + dF)
    tau = tau + dtau
    phase = (phase + dphase) mod 2^24

.. list-table:: Default gains
   :header-rows: 1

   * - Gain
     - Acquisition m, s
     - Tracking m, s
   * - Timing Kp
     - 7, 4
     - 9, 6
   * - Timing Ki
     - 10, 17
     - 12, 17
   * - Carrier Kp
     - 5, 4
     - 13, 6
   * - Carrier Ki
     - 13, 14
     - 10, 15

In loop terms the acquisition gains correct about 0.35 of a timing error and
0.31 of a phase error each repetition, and add 0.05 of the phase error to the
phase step of a repetition. The tracking gains are 0.1, 0.2 and 0.02. Carrier
acquisition gains of 0.5 and 0.1 lowered the mean A / sigma at the signal test
and caused marker errors at Eb/N0 1.2 dB. The
timing integral gain is kept small in acquisition, because a larger one let the
pull-in from a quarter-chip error overshoot the rate, and the drift of
+/-100 ppm is only 0.0064 samples a repetition. The carrier tracking gains
start with MARKER, so that the frequency word settles before the payload. With
acquisition gains up to the payload, the frequency left a residual of about
0.03 rad a symbol that made some payloads slip by half a cycle for hundreds of
symbols.

Burst sequence
--------------

Repetitions are counted r = 0, 1, ... from the first PULL-IN repetition, one
every 64 chip strobes.

.. list-table::
   :header-rows: 1

   * - State
     - Repetitions
     - Steps
   * - SEARCH
     - 
     - threshold test on every filtered sample
   * - ACQUIRE
     - 
     - from the crossing, through the peak window, to the strobe of chip 0
       of r = 0
   * - PULL-IN
     - r = 0 to P - 1
     - loops at acquisition gains, despread by p
   * - ESTIMATE
     - r = P to P + K_a - 1
     - loops as before, sums Z and S_v
   * - MARKER
     - r = P + K_a to the marker
     - tracking gains, folded phase error, marker test from r = P + K_a + 1
   * - PAYLOAD
     - N symbols after the marker
     - tracking gains, decisions, metrics

Estimate. Over the ESTIMATE repetitions ::

    Z = sum of c(0)  (complex)
    S_v = sum of Re c(a)^2 for a = 1 to 63

The magnitude of Z is taken from the CORDIC as ::

    A_q = (M_Z 39797) >> 16

where M_Z is the CORDIC magnitude of Z and 39797 / 2^16 is the inverse CORDIC
gain. The amplitude is A = A_q / K_a and the noise variance
sigma^2 = S_v / (63 K_a). The magnitude of the coherent sum is used rather
than its real part, because the carrier loop is still pulling in the
frequency during ESTIMATE. In a short run with the real part (10 bursts at
1.4 dB) the mean A / sigma was 3.14 against the ideal 3.54, and a normal fit to
its spread failed about 2e-3 of the bursts at S = 1.75.

Signal test. When the last ESTIMATE repetition is complete the burst passes if ::

    Z is not zero and 63 x 16 (Re(Z)^2 + Im(Z)^2) >= 64 K_a S_v

which is A >= S sigma with S = 2. A failed test is a false detection. For noise
alone each c(0) is a complex Gaussian value of variance 2 sigma^2 that the
loops cannot bias, because a repetition's correction takes effect only on
later repetitions. abs(Z) / K_a is then Rayleigh distributed and passes with
probability exp(-S^2 K_a / 2), 1.1e-7 at K_a = 8.

Gain. The metric gain is G_q = min(65535, G_1, G_2) with ::

    G_1 = floor(63 A_q 2^20 / S_v)   (not taken when S_v = 0)
    G_2 = floor(43 K_a 2^20 / A_q)   (not taken when A_q = 0)

G_1 is A / sigma^2 and G_2 is 43 / A, both with 20 fraction bits. A sequential
divider forms the one selected by comparing 63 A_q^2 with 43 K_a S_v. It has
the first MARKER repetition to finish, because payload symbol 0 can be
repetition P + K_a + 1.

Marker test. The test decides on each repetition r of MARKER from r = P + K_a
+ 1 on whether the marker was the two repetitions before it, so that r is
payload symbol 0. It uses v_r, 2 K_a times the real part of repetition r's
correlation with p, which is formed from the derotated on-time chips z_k
whatever the repetition is then despread by::

    v_r = 2 K_a sum over k = 0 to 63 of p_k Re z_k

The marker is found at r - 2 and r - 1 when ::

    v_r > 2 v_(r-2) - A_q
    v_r > 2 (v_(r-2) + v_(r-1)) - A_q
    v_r < A_q - 2 (v_(r-2) + v_(r-1))

with v_(r-2) from the last ESTIMATE repetition when r = P + K_a + 1. The
three tests compare the likelihood of a marker at r - 2 and r - 1, followed by
a payload symbol whose Re c(0) has mean zero, with those of a marker one
repetition later, two repetitions later and not yet begun, for Gaussian values
of mean A (p), -A (the marker) or zero, with A = A_q / K_a. Between a marker
at its place and one a repetition early or late two repetitions differ, with
a distance of 2.24 A between the means, so a wrong choice has the probability
Q(1.12 A / sigma), against Q(A / sigma) for the sign of one repetition. No
test asks for the sign of a single repetition, so a marker repetition near
zero does not by itself move the marker.

A repetition that passes is despread by the cover from s_0 as payload symbol
0, and later ones as the following symbols. Every other MARKER repetition is
despread by p. When the test on repetition R + 1 fails, the burst is a
timeout. A signal test failure or a timeout decided on repetition r takes
effect where a loop update of r would: the chip path stops after the strobe of
chip 63 of repetition r + 1, FALSE_DETECTS counts, nothing is emitted and
crossings are tested again from the next filtered sample. After a failed
signal test the marker test is not applied.

Payload. Symbol j = 0 to N - 1 gives one beat of metrics with tuser equal to
CODE_SLOT and tlast on j = N - 1. At the strobe of the last chip of symbol
N - 1 the chip path stops and SEARCH resumes with the next filtered sample.
When N is 1, symbol 0 is found only after its last chip, so the chip path
runs one more repetition, which is despread by p as in MARKER and gives no
beat, and stops at its last chip.

Clearing the sum after a burst. Let n_e be the filtered sample that completed
the chip at which the chip path stopped after a received burst. That chip's
on-time instant t lies in n_e - 3 <= t < n_e - 2 (see Chip timing and
interpolation). Product Dq_m pairs the correlation window of C_m, filtered
samples m - 126 to m, with that of C_(m-128), samples m - 254 to m - 128, so
every product with m <= n_e + 251 takes a sample at or before t. When the next
burst's preamble starts at once, such products pair its first repetition with
the ended burst's last one and carry the angle of neither burst, and the sum
still holds the ended burst's own products, those of its marker among them
when M <= K_det, M being the repetitions run after the marker (N, or 2 when N
is 1). At a small K_det one or two of these cross the threshold and give a
wrong theta, and the burst fails the signal test, or the residual rotation
moves its marker test to a wrong repetition. The sum is therefore cleared at
n_e: from n_e + 1 on ::

    S_n = sum over j = 0 to K_det - 1 with n - 128 j > n_e + 251 of Dq_(n - 128 j)

which is zero up to n_e + 251. The energy and the held energy run on, and
crossings count from n_e + 1. A preamble that follows at once is crossed once
its own products reach the threshold, as a preamble that follows noise is. The
first of them, that of its second repetition with its first, peaks where the
window of C_(m-128) starts at the preamble's first chip, one chip after t, at
about n_e + 253, and so takes part. A crossing by preamble repetition
R - P - K_a - 2 puts the marker after the last ESTIMATE repetition, which the
rule R >= K_det + P + K_a + 10 leaves room for.

Preamble at the end. A burst detected too late for its own marker can take
its payload in the next burst's preamble and end there, at a place that its
timing does not tell from a right end. The samples just before n_e then hold
the next preamble, and the products after n_e, whose windows reach back to
n_e - 253, pair its own repetitions. The sum is then cleared at n_e alone,
and takes the products Dq_m with m > n_e from n_e + 1 on, when for some m
with n_e - 128 < m <= n_e ::

    16 K_det (Re(Cq_m)^2 + Im(Cq_m)^2) > E_m  and
    16 K_det (Re(Cq_(m-128))^2 + Im(Cq_(m-128))^2) > E_m

that is, when both correlations of a product of the last repetition before the
end are more than half as large as those of a preamble at the energy E_m. For
a noiseless preamble of chip amplitude a at the right phase, C is 64 a, Cq
about 4 a and E about 64 K_det a^2, so 16 K_det abs(Cq)^2 is 4 E. A payload
repetition correlates with p to a fraction of that at any phase, so a product
of a right end that pairs a payload repetition with anything stays below the
test while E holds the payload's energy. When N is 1 the chip path's last
repetition can already be the next preamble's first, and its product pairs it
with payload symbol 0. At K_det 1, E then covers that first preamble
repetition alone, so after a burst much stronger than the next one the test
can pass on payload symbol 0; the clear at the end alone then keeps out the
product of that pair, which is the one at or before n_e. The test and E are
taken at every sample, in every state. The products before n_e are dropped in
this case too, because when the end lies in one of the next preamble's first
K_det repetitions they reach back into the ended burst, its marker among them.
The end of a false detection does not clear the sum, so that a preamble on
which the detection was made too early is crossed again as soon as it can be.

Metrics
-------

For payload symbol j and row a::

    mu(a) = clamp(((G_q Re c(a) + 2^19) >> 20) + 20, 0, 63)

that is round(G Re c(a)) + 20 with ties rounded up. Below the cap G = A /
sigma^2 puts the metrics on the decoder's scale, 2 c(a) / N0 for unit symbol
energy. Above it the winning row's mean metric is 63.

CORDIC
------

The CORDIC works in vectoring mode on a pair (x, y) of signed integers of up
to 24 bits. In full mode it gives the angle over the whole circle, in folded
mode the angle of the vector or of its negation, whichever has x >= 0.

1. z = 0. If x < 0, both are negated, and in full mode z = 2^19.
2. x and y are multiplied by 16.
3. For i = 0 to 15, if y >= 0: x += y >> i, y -= x_old >> i, z += A_i, and
   otherwise x -= y >> i, y += x_old >> i, z -= A_i. x_old is x before the
   step.
4. The angle is ((z + 8) >> 4) mod 2^16 as a 16-bit signed value, in 2^-16
   cycle. The magnitude is x >> 4, about 1.6468 times the length of (x, y).

A_i = round(2^20 atan(2^-i) / (2 pi)): 131072, 77376, 40884, 20753, 10417,
5213, 2607, 1304, 652, 326, 163, 81, 41, 20, 10, 5.

Records
-------

The model reports, and the testbench compares, the following values.

.. list-table::
   :header-rows: 1

   * - When
     - Values
   * - Every filtered sample
     - y_n, C_n, Dq_n, S_n, E_n, H_n, crossing
   * - Every repetition and symbol
     - state, r, payload symbol j, the 64 c(a), w, e_p, X, e_t, and tau, nu,
       phase and F as they are for chip 0, the 64 metrics in the payload
   * - Every detection
     - n_0, n*, q, theta, M_S, U, phase_0, Z, A_q, S_v, G_q, signal test, marker
       repetition (the second one of the marker), how the burst ended and on
       which sample

Waveform generator
------------------

``model/fk_dm_wave.c`` generates the input in floating point. Every input
sample evaluates the closed form of the pulse at its exact time for each chip
within 6 chips, so fractional timing and the sample clock offset are exact. A
burst's samples are scaled so that their expected total RMS, with signal power
1 and noise power 2 N0 a sample (N0 = 1 / (Ec/N0)), equals the requested
level. Noise alone is scaled by its own power. Each part is then rounded to the
nearest integer and clamped to -2048 to 2047. Samples before and after the
burst carry noise at the same scale.

For the chain runs Ec/N0 = Eb/N0 x 6 R_c / 64, with R_c = K / N of the code
(0.7569 for ``codes/r075.json``), so that Eb/N0 has the meaning of the
decoder's error-rate runs. The preamble's energy is not charged to Eb.

Model programs
--------------

``model/dm.mk`` builds the model into ``build/model/libfk_dm.a`` and
``libfk_dm.so`` (the testbench calls it over DPI through
``model/fk_dm_model.h``) and has two targets.

.. list-table::
   :header-rows: 1

   * - Target
     - Run
   * - ``dm-model-test``
     - Constant tables, FHT, CORDIC, interpolator and derotation; 18 bursts of
       200 symbols at Ec/N0 +10 dB over the corners of frequency, clock offset,
       timing phase and level, every symbol and the payload start checked; two
       noiseless bursts back to back; the marker test on set values, and with
       each inequality deciding alone one step below, at and one step above
       its bound; a burst of one symbol, which ends one repetition after it; a burst at Ec/N0
       0 dB after false detections on noise at a third of the threshold; two
       full bursts at Eb/N0 1.4 dB and one at Ec/N0 +10 dB through the gf64
       decoder model; 2e6 samples of noise at
       three levels with no detection at the default threshold, and the same
       at a third of it with every detection ending false and no beat; the
       scalar record access. It ends with ``N passed, N failed``.
   * - ``dmfer``
     - Bursts of the code ``DMFER_CODE`` (``codes/r075.json``) with a random
       codeword, carrier phase, timing phase, frequency offset within
       +/-0.4 % of the chip rate, clock offset within +/-100 ppm and level
       between 1/16 and 1/4 (log-uniform), R = 32, after 1,600 to 1,728
       samples of noise (the detector is armed after 1,152), through the model
       and the
       gf64 decoder model at Imax 8, beside the decoder on ideal metrics of the
       same codeword. ``EBN0`` and ``FRAMES`` select the points and bursts a
       point. It reports both FERs, missed bursts, false detections, marker
       errors, beats outside a burst, the payload's symbol error rate and the
       mean, spread and lowest A / sigma at the signal test.
       ``DMFER_ARGS`` passes ``--freq``, ``--ppm``, ``--level LOW:HIGH``,
       ``--thresh``, ``--reps``, ``--det``, ``--pull``, ``--amp`` (checked
       against the repetition-sum rule), ``--gain INDEX:MANT:SHIFT``,
       ``--corners 1`` (both offsets at the ends of their ranges),
       ``--acquire 1`` (bursts of 8 payload symbols, each stopped at its first
       payload beat and not decoded, about 30 times faster),
       ``--follow DB:GAP`` (a stronger burst before each burst, described
       below), ``--verbose 1``
       (a log line of every failing burst) or ``--noise SAMPLES`` (noise
       alone at three levels, with the count of samples above several
       thresholds). Missed bursts are split by cause (no detection, signal
       test, marker timeout) and marker errors into early and late.

Without ``--follow`` the model is restarted before every burst, so a burst
follows noise only. With ``--follow DB:GAP`` each trial restarts the model,
sends 1,600 to 1,728 samples of noise and a burst of 32 payload symbols whose
level is DB dB above that of the measured burst, and then the measured burst,
through the same model with no restart. The stronger burst has the measured
burst's Ec/N0, or the chip Ec/N0 ECN0 (in dB) with ``--follow DB:GAP:ECN0``,
and offsets of its own, drawn like those of the measured burst. Its 32
symbols outlast the detector's memory of K_det + 5 repetitions. The measured
burst's first chip is placed GAP to GAP + 2 samples after the place of the
chip that would follow the stronger burst's last, so GAP = 0 gives two bursts
with no pause. Each burst's samples come from its own waveform, and the pulse
tails are cut where the two meet. The measured burst's level is drawn
between the low end of ``--level`` and the high end less DB, so that both
bursts stay within the input range. BURST_SYMS is 32 for crossings before
the stronger burst's marker and the code length after it.

The measured burst is counted as in the default mode. A detection that is in
PAYLOAD when the measured burst's samples begin is left out, because its
payload started before that burst, while a detection still acquiring can
take the burst. False detections are counted from that point on. The
stronger burst's outcome is not counted, and the run adds a line with the
number of stronger bursts received and the first detections of the measured
bursts by preamble repetition.

Measured performance
--------------------

The figures below come from the model at the default configuration. A burst
through the whole chain takes about 0.3 s of one core, so each point of
20,000 bursts is made of four runs of 5,000 with their own seeds. The
missed-burst and marker counts at the worst offsets come from runs with
``--acquire 1`` at 20,000 bursts, in which detection, the signal test and
the marker test see the same samples as in a chain run of the same seed.

.. list-table:: Chain runs, random offsets, 20,000 bursts a point (``make dmfer EBN0=x FRAMES=5000 DMFER_SEED=s``)
   :header-rows: 1

   * - Eb/N0
     - Seeds
     - FER, chain
     - FER, ideal metrics
     - Missed
     - Marker errors
     - Symbol error rate
     - Mean A / sigma
   * - 1.4 dB
     - 73, 76, 79, 82
     - 0.0692
     - 0.0007
     - 11
     - 6
     - 0.149
     - 3.43
   * - 1.5 dB
     - 71, 74, 77, 80
     - 0.0138
     - 0.00015
     - 5
     - 5
     - 0.140
     - 3.47
   * - 1.6 dB
     - 72, 75, 78, 81
     - 0.00355
     - 0.00005
     - 5
     - 2
     - 0.131
     - 3.51

Interpolated on the logarithm of the FER, the chain reaches FER 1e-2 at
1.52 dB. The decoder on ideal metrics reaches it at 1.29 dB
(``make fer VARIANT=gf64``, 20,000 frames a point, with the code's recovery
offset of 1), so the loss is 0.23 dB against the target of 1.0 dB. Every
missed burst failed the signal test. At the worst offsets
(``make dmfer EBN0=1.6 FRAMES=3000 DMFER_SEED=21 DMFER_ARGS="--corners 1"``)
the chain FER at 1.6 dB was 0.0157 against 0.00067, with 4 bursts missed and
5 marker errors, in a run made with the threshold test on E_n alone, the
marker test of one repetition at a time and the decoder's Q' of 6 bits for
the update, which has not been repeated.
The acquisition runs below were made with the design of this chapter, and the
noise run with H_n.

.. list-table:: Missed bursts and marker errors, 20,000 bursts (``make dmfer EBN0=x FRAMES=20000 DMFER_SEED=s DMFER_ARGS="--acquire 1"``)
   :header-rows: 1

   * - Run
     - Missed (signal test, marker timeout)
     - Marker errors (early, late)
     - First detection after repetition 15
     - A / sigma, mean and deviation
   * - 1.6 dB, random offsets, seed 31
     - 2 = 1e-4 (2, 0)
     - 0
     - 1
     - 3.51, 0.39
   * - 1.6 dB, worst offsets (``--corners 1``), seed 32
     - 11 = 5.5e-4 (11, 0)
     - 6 (2, 4)
     - 13
     - 3.50, 0.40
   * - 1.4 dB, random offsets, seed 33
     - 6 = 3e-4 (6, 0)
     - 4 (2, 2)
     - 3
     - 3.43, 0.39
   * - 1.4 dB, random offsets, seed 1 (``make dmfer EBN0=1.4,1.6
       FRAMES=20000 DMFER_ARGS="--acquire 1"``)
     - 10 = 5e-4 (10, 0)
     - 3 (0, 3)
     - 3
     - 3.43, 0.39
   * - 1.6 dB, random offsets, seed 1 (the same run)
     - 1 = 5e-5 (1, 0)
     - 4 (2, 2)
     - 1
     - 3.51, 0.39

These runs were made with both the held energy of the threshold test and the
marker test with its look-ahead. No burst was missed for want of a detection or by the marker timeout. The
missed-burst target (at most 1e-3 at the chain's FER 1e-2 point) is met at
random and at the worst offsets. On the same bursts the earlier marker test
took 8, 22, 22, 19 and 14 markers at a wrong repetition and missed 2, 1, 3,
1 and 2 bursts by its timeout.

Every burst of the runs above follows noise. In the runs below each burst at
1.6 dB follows a burst 10 dB stronger at random offsets (``--follow``, see
Model programs). With the same seed, the chain runs and those with
``--acquire 1`` gave the same missed bursts, marker errors, false detections
and first detections. Only the lowest A / sigma differs, because the two
modes see different samples after the measured burst's marker. The first
detection is given as the preamble repetition, counted from 0, whose last
chip is at the peak.

.. list-table:: Bursts after a burst 10 dB stronger, 1.6 dB (``make dmfer EBN0=1.6 FRAMES=n DMFER_SEED=s DMFER_ARGS="--follow 10:GAP"``, and the same with ``--acquire 1``)
   :header-rows: 1

   * - GAP
     - Seeds, bursts
     - Missed, all at the signal test
     - Marker errors (early, late)
     - First detection
     - First detection after repetition 15
     - FER, chain
   * - 0
     - 61, 2,000
     - 1 = 5e-4
     - 0
     - Repetition 10 to 12 in 99 %, 9 to 20
     - 2
     - 0.0070
   * - 500
     - 62, 2,000
     - 1 = 5e-4
     - 0
     - Repetition 7 or 8 in 98.6 %, 6 to 12
     - 0
     - 0.0040
   * - 1,500
     - 63, 2,000
     - 0
     - 1 (0, 1)
     - Repetition 3 to 6 in 87 %, 2 to 11
     - 0
     - 0.0020
   * - 0
     - 64 to 67, 4 x 5,000
     - 11 = 5.5e-4
     - 6 (4, 2)
     - Repetition 10 to 12 in 99.2 %, 9 to 21
     - 16
     - 0.0048

No burst was missed for want of a detection or by the marker timeout, and
the stronger burst was received in 19,991 of the 20,000 trials. At GAP = 0
the missed-burst rate is within the target of 1e-3, and about seven times
the rate after noise alone (3 in 40,000 on seeds 31 and 1 above). With 11
misses in 20,000, the rate is below 9.1e-4 at 95 % confidence, so the margin
is small. Each measured burst's
level lies between 1/16 and 1/4 less 10 dB, so that the stronger burst stays
within the input range.

.. list-table:: Variants, 1.6 dB (``make dmfer EBN0=1.6 FRAMES=n DMFER_SEED=s DMFER_ARGS="--acquire 1 --follow 10:GAP ..."``)
   :header-rows: 1

   * - Variant, GAP, seeds, bursts
     - Missed, all at the signal test
     - Marker errors (early, late)
     - First detection
   * - ``--level 0.0625:0.790569``, the measured burst between 1/16 and 1/4
       and the stronger one up to 0.79 of full scale, GAP = 0, seed 71,
       5,000
     - 4 = 8e-4
     - 1 (1, 0)
     - Repetition 10 to 12 in 99.2 %
   * - ``--follow 10:0:10``, the stronger burst at Ec/N0 +10 dB, seed 72,
       5,000
     - 3 = 6e-4
     - 1 (0, 1)
     - Repetition 11 or 12 in 99.1 %
   * - ``--det 4``, K_det = 4, GAP = 0, seed 73, 2,000
     - 0
     - 1 (0, 1)
     - Repetition 7 or 8 in 96.8 %
   * - ``--corners 1``, worst offsets for both bursts, GAP = 0, seeds 74
       to 77, 4 x 5,000
     - 65 = 3.25e-3
     - 12 (1, 11)
     - Repetition 10 to 12 in 97.3 %, 9 to 25, after 15 in 126
   * - The same, GAP = 500, seed 79, 5,000
     - 1 = 2e-4
     - 1 (0, 1)
     - Repetition 7 or 8 in 97.0 %, after 15 in 2
   * - The same, GAP = 1,500, seed 78, 5,000
     - 3 = 6e-4
     - 2 (2, 0)
     - Repetition 3 to 7 in 89.8 %, after 15 in 7

All sixteen runs of the two tables were made again with ``--acquire 1``
once the sum was cleared after every received burst, the stronger one of
32 symbols included. Every figure came out the same but for seed 72, with
one marker error fewer, and seed 73, with no missed burst. The chain FER
column was not run again.

At the worst offsets a burst with no pause after one 10 dB stronger is
missed in 3.25e-3 of trials, which does not meet the target of 1e-3, against
5.5e-4 after noise alone (seed 32 above). With
``--verbose 1`` on seed 74, each of its 15 missed bursts was first detected
at preamble repetition 17 to 25, too late for the marker, and had A / sigma
of 0.13 to 1.99 at the signal test. The misses at random offsets have not
been traced.

.. list-table:: Other runs
   :header-rows: 1

   * - Run
     - Result
   * - ``make dmfer DMFER_SEED=2 DMFER_ARGS="--noise 200000000"`` (2e8
       samples at each of the levels 1/16, 1/8 and 1/4)
     - No detection in the 6e8 samples. The statistic 64 abs(S) / E exceeded
       2500 / 2^16 on 7, 16 and 0 samples at the three levels and
       3000 / 2^16 on none. The target is at most one false detection in
       1e7 samples.
   * - ``make dmfer EBN0=20 FRAMES=100`` (Ec/N0 +8.5 dB)
     - Chain FER 0, mean A / sigma 29.7. The decoder on ideal metrics fails
       every frame at this point, because unscaled metrics of 2 c(a) / N0
       clamp many rows at 63, which is the case that the cap 43 / A avoids.
   * - ``make dm-model-test``
     - 41 passed, 0 failed, 1 listed known issue

Limits
------

* A marker is still found at a wrong repetition in up to 2.5e-4 of bursts at
  1.4 and 1.6 dB (0 to 5 in 20,000 in the runs above), where the design
  review asks for none. Of the 16 in those runs, 13 are one repetition late
  or early. In the late ones the first marker repetition comes out near zero
  and payload symbol 0, despread by p, strongly negative, which the test
  cannot tell from a marker one repetition later. Two more, 2 and 7
  repetitions early, come where the carrier phase had turned by about 100
  degrees in MARKER, and one burst at 1.4 dB locked 180 degrees off in
  PULL-IN, which loses it with any marker test. A
  longer marker or a look-ahead of more than one repetition would be needed
  to lower them further.
* A first detection so late that the first marker repetition falls in the
  last ESTIMATE repetition still finds the marker, but that repetition's
  phase error is taken over the full circle and turns the carrier, and Z
  loses two repetitions' worth of A. One whose ESTIMATE window covers both
  marker repetitions takes payload repetitions for the marker or is lost by
  the timeout.
* The signal test cannot hold both of its bounds below 1e-6 at K_a = 8.
  Noise passes with probability (1 + 2 S^2 / 126)^(-63 K_a / 2), 1.8e-7 at
  S = 2. Bursts at 1.4 dB failed it in 4 of 20,000 timely detections (2e-4),
  and a normal fit of A / sigma gives 1.4e-4. Both bounds at 1e-6 need
  S of 1.88 or more for noise and 1.56 or less for bursts.
* A first detection that fails the signal test loses its burst, because the
  next crossing comes at preamble repetition 21 or later.
* At the worst offsets 6.5e-4 of bursts at 1.6 dB are first detected after
  preamble repetition 15, and these are half of the missed bursts there.
* The detector's frequency estimate at the operating point has a spread of
  about 0.18 rad a repetition. The acquisition loop removes it during PULL-IN
  and ESTIMATE, and its residual lowers A / sigma at the signal test.
* A burst that follows at once a received burst is crossed once its own
  products refill the cleared sum, the first of them that of its second
  repetition with its first, while H still holds the energy of the ended
  burst. After a burst 10 dB stronger it is first detected 10 to 12
  repetitions in at the operating point (see Measured performance). In a
  model probe outside the make targets with noiseless bursts back to back,
  12 a group, at levels from 1/16 to 1/4 of full scale and at the least R,
  every following burst was received, 3,300 at each of 14 settings of
  K_det from 1 to 15 and N from 1 to 9. At (K_det, N) = (2, 2), (2, 3),
  (3, 4), (4, 5), (5, 6) and (6, 7) the earlier rule, a clear at the end
  alone taken only at M <= K_det, lost 38, 391, 193, 66, 21 and 8 of them.
* The preamble test at the end compares each correlation with half a
  preamble's at the energy E, and E holds the noise as well. It passes with
  a margin of 4 in power without noise and has none left at a chip Ec/N0 of
  about -5 dB. An end inside the next preamble that it misses clears the
  sum up to n_e + 251, and that burst is crossed about two repetitions later
  than after the clear at the end alone. In a model probe outside the make
  targets (ENABLE inside a short burst's preamble with a second burst right
  after it, at the reset values), the second burst was received in the same
  trials as with the earlier rule at 10 dB (561 of the 575 whose first
  burst ended inside its preamble) and at 0 dB (378 of 390), but at -10 dB
  in 26 of 58 against 35, the lost ones ending in its preamble repetitions
  9 to 14.
* A right end that the preamble test takes for one inside a preamble
  clears the sum at the end alone, and the first repetition's products
  after it, which pair the next preamble with the ended burst, can then
  cross with a wrong angle at a small K_det. Both correlations of a
  product of the last repetition must exceed half a preamble's, which a
  payload repetition reaches only by chance while E holds its energy. In
  the model probes above no right end was so taken but at K_det 1 with N =
  1, where 112 of 3,600 were, after bursts stronger than the next; none of
  the following bursts was lost there. None was taken at 0 dB and -5 dB
  with K_det 2 and N = 2 (57,600 ends; at 0 dB no following burst was lost
  of 39,600, against 106 of 13,070 with the earlier rule), or at -10 dB
  with K_det 8 and N = 1, 2, 6 and 9 (14,386 ends; 7 of 13,186 following
  bursts lost, against 10 of 13,183).
* The default THRESH fires on noise at small K_det. A model probe outside
  the make targets gave 617 and 164 detections in 2e6 samples at level 1/8
  at K_det 2 and 3, 16 at K_det 4 and none at K_det 8, and at K_det 2 lost
  43 of 96 first bursts after noise. The interface gives no threshold for
  each K_det.
* The end of a false detection does not clear the sum. When a burst is
  detected late and fails the signal test near its end, its marker is still
  in the sums, and a preamble that follows at once can cross early with
  theta pulled toward the old offset.
* A burst that begins shortly after the end of a stronger one is detected
  later, because H holds the stronger burst's energy. In ``strong_step`` the
  second burst, 12 dB weaker and 300 samples after the first, was detected 5 or
  6 repetitions into its preamble on seeds 1 to 20 of
  ``make test-demod-sweep``, against 2 in ``strong``, where it comes 3,000
  samples after the first.
  At the operating point a burst with no pause after one 10 dB stronger is
  first detected at preamble repetition 10 to 12 and missed at the signal
  test about seven times as often as after noise, and at the worst offsets
  it is missed in more than 1e-3 of trials (see Measured performance).
