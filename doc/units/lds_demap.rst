lds_demap
=========

The demapper turns every equalized slot into six 6-bit LLRs and drives ``m_axis``. It estimates the noise variance of each polarization from the pilots, forms one LLR scale per polarization and superframe from that estimate and LLR_SCALE, and measures EVM, pilot bit errors and clipping for the monitor. One beat is taken per clock with gaps and the unit never stalls.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 6 18 54

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - logic
     - Clock and asynchronous active-low reset.
   * - ``skew_demap_out``
     - in
     - ``out_t``
     - Equalized slots with flags.
   * - ``skew_demap_hdr``
     - in
     - ``sf_hdr_t``
     - Header, valid with the sof beat.
   * - ``m_axis_tvalid``, ``m_axis_tlast``
     - out
     - 1 each
     - Output beat valid, last beat of a superframe.
   * - ``m_axis_tdata``
     - out
     - 2 x LANES x 36
     - LLRs, packed as in the interface chapter.
   * - ``m_axis_tuser``
     - out
     - 2 x LANES x 2
     - Pilot and erasure flags, packed as in the interface chapter.
   * - ``demap_mon_stat``
     - out
     - ``demap_stat_t``
     - Per-beat measurements and the noise variance in use.
   * - ``demap_mon_sf_out``
     - out
     - 1
     - High in the cycle a superframe's last beat is on ``m_axis``.

In what follows z is one 12-bit component of a slot value, and g, m and o are the grid shift, the bits per component and the outer level of the superframe's format (6, 1, 1 for QPSK, 5, 2, 3 for 16-QAM and 4, 3, 7 for 64-QAM).

LLRs
----

Component I of a slot gives LLRs 0 to m - 1 and component Q gives LLRs m to 2m - 1, most significant label bit first. Fields 2m to 5 are zero. A component carries level ``a_l = (2l - 2^m + 1) 2^g`` with label ``gray(l) = l ^ (l >> 1)`` for l = 0 to 2^m - 1, and bit j of the component (j = 0 for the most significant) is bit m - 1 - j of gray(l). For every bit j the exact max-log metric in LSB squared is

``D_j = min over l with bit j = 1 of (z - a_l)^2  -  min over l with bit j = 0 of (z - a_l)^2``

which is positive when bit 0 is the more likely value. The LLR is

``LLR_j = max(-31, min(31, rnd(D_j k, sh)))``

with the scale mantissa k and shift sh of the polarization for the superframe, given below. Pilot slots and erased slots (``erase[pol][i]`` set) carry six zero LLRs. ``m_axis_tuser`` carries the pilot flag and the erasure flag of the slot as they arrive, except in the first superframe after a lock.

A superframe whose header has ``first_after_lock`` is blanked at the output stage. The flag is the one of the input transposer's tag, which moves it past a dropped superframe. Every slot of it leaves with its erasure flag set for both polarizations and six zero LLRs, pilots included, while the pilot flags are unchanged. The blanking acts behind everything else in the block. lds_skew has already filtered and adapted on the superframe with the flags from lds_xpose_out, this unit takes its noise estimate from it, and the monitor increments below count it as any other superframe.

The RTL forms D_j as ``4 p 2^g (z - q 2^g)``, where 2p is the nearest level with bit value 0 minus the nearest level with bit value 1, and 2q is their sum, both in grid units. This is the same integer, so the rounding acts on the exact product.

Noise variance
--------------

The estimate of polarization pol is taken from the pilot slots of beats 0 to S/2 - 1 of a superframe whose erasure flag for pol is clear and whose two components lie on the sides of their known pilot bits (z >= 0 for a bit of 1). The window ends at mid-superframe so that the estimate and its scale are ready before the next superframe starts. A pilot decided in another quadrant has been turned by a step or a slip that no flag marks, such as a head pilot outvoted by the head decision, and its squared error of 4 o^2 2^(2g) or more would outweigh the rest of the window (design review SH2 to SH6). Noise alone rarely moves a pilot across an axis. The model run ``python3 dv/model/erasure_causes.py --snr 10.43 --superframes 400`` (QPSK, LANES = 8) found 19 of 34,742 unerased pilots of the window decided in another quadrant, and leaving them out lowered the mean squared error of the window by 0.31 %. The same run at the 9.8 dB of the case found 39 of 34,206 and 0.62 %, and with ``--format 16qam --snr 17.17`` and ``--format 64qam --snr 25.58`` over 200 superframes it found none of about 17,000. For each such slot with known pilot bits (c_I, c_Q) from ``lds_pilot_gen``, the error of each component is ``e = z - (2c - 1) o 2^g``. With E the sum of ``e_I^2 + e_Q^2`` over the window and n_c twice the number of slots used, the estimate in units of 2^-4 LSB squared per component is

``N_est = min(65535, max(8, floor(16 E / n_c)))``

computed by the sequential divider below. A superframe in which n_c = 0 makes no estimate.

Each polarization keeps the latest estimate and a flag that says whether it is valid. Reset clears the flag, and so does the sof beat of a superframe whose header has ``first_after_lock``. A superframe that makes an estimate stores it and sets the flag, after its own scale has been taken. At its sof beat every superframe takes for each polarization

- ``N = N_est`` when the flag is set;
- otherwise ``N = max(8, noise_default)`` of its own header.

So the first superframe after reset or after a lock, and every superframe until one has made an estimate, uses the programmed default. NOISE_DEFAULT is in the same units as N_est, and its reset value 0x0400 stands for 64 LSB squared per component.

Scale
-----

The LLR of the formula above equals ``(LLR_SCALE / 64) (D_j / (2 sigma^2))`` with sigma^2 = N / 16, to within the truncation of k, so LLR_SCALE = 64 gives the natural LLR in units of one. With LS = ``llr_scale`` of the superframe, the scale is formed at the sof beat for each polarization:

- e_n is the index of the most significant one of N (3 to 15) and ``n_n = N 2^(15 - e_n)``;
- if LS = 0 then k = 0 and sh = 15;
- otherwise e_l is the index of the most significant one of LS (0 to 7), ``l_n = LS 2^(7 - e_l)``, ``k = floor(l_n 2^20 / n_n)`` (2048 to 8160, 13 bits) and ``sh = e_n - e_l + 15`` (11 to 30).

The quotient is found by restoring division, two quotient bits per cycle, in lds_recip. The same unit forms N_est from E and n_c. Neither uses a divide operator.

Measurements
------------

``demap_mon_stat`` carries the increments of a beat four cycles after the beat is on ``m_axis``, and zero in the other cycles. The lag is the same for every LANES up to 256 and leaves room for the clip count, which is summed after the LLRs are final. For each polarization:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Increment per beat
   * - ``evm_err``
     - Sum of ``(z_I - d_I)^2 + (z_Q - d_Q)^2`` over data slots whose erasure flag is clear, with d the slicer decision of the datapath chapter.
   * - ``evm_ref``
     - Sum of ``d_I^2 + d_Q^2`` over the same slots.
   * - ``pilot_bit_err``
     - Number of bits in error over pilot slots whose erasure flag is clear. The hard decision of a component is 1 for z >= 0 and 0 otherwise, and is compared with the known pilot bit.
   * - ``llr_clip``
     - Number of data slots whose erasure flag is clear and in which at least one LLR was clipped, that is where ``rnd(D_j k, sh)`` lies outside -31 to 31.
   * - ``noise_var``
     - N of the superframe, loaded with the increments of its first beat and held. It is not an increment.

``sf_done`` is high with the increments of the last beat of a superframe. ``demap_mon_sf_out`` is high with the beat that carries ``m_axis_tlast``.

Timing
------

A beat on ``skew_demap_out`` in cycle c leaves on ``m_axis`` in cycle c + 13, whatever the gaps. The first eight cycles hold the data while the scale of the superframe is computed (one cycle to normalize N and LS, seven cycles of division), and the next five form and clip the LLRs. The noise estimate of a superframe is stored at most 16 cycles after beat S/2 - 1 enters, well ahead of the next sof beat, which comes at least S/2 + 1 cycles later. The pilot references come from an instance of lds_pilot_gen driven by ``skew_demap_out`` and its header.

The data delay, the pilot and erasure flags of each slot, the LLRs, the blanking and the EVM terms of four consecutive slots are held in one ``lds_demap_slice``, LANES/4 instances in all. lds_demap keeps the superframe settings, the pilot measurements of the candidate slots, the scale, the noise estimate and the sums over the beat. It passes k, the offsets of the scale and the blanking flag to the slices as their values for the next cycle, and each slice registers its own copies, so the LLRs are formed with the same values in the same cycles.
