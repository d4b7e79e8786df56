Fixed-point loss
================

The bit-accurate model, which the RTL equals slot for slot, loses a few percent of BER against the floating-point model. ``python3 dv/model/fixed_loss.py`` runs both models on one channel and counts the hard decisions of the bit-accurate model's unerased data slots of every output superframe after the first, and the floating-point model's decisions on exactly the same slots. With ``--distance-frac N`` it runs the bit-accurate chain once more with the BPS distances kept in 2^-N of the squared grid unit, which for N = 8 is the exact square of the quantized error. In the bit-accurate demapper the hard decision is the sign of the LLR, and a zero LLR counts as bit 0.

16-QAM in AWGN
--------------

AWGN only at 16.54 dB, LANES = 128, 6 superframes with data seed 11 and noise seed 12 (``python3 dv/model/fixed_loss.py CASE --superframes 6 --data-seed 11 --noise-seed 12 --distance-frac 8``). The case ``qam16_awgn`` carries the acceptance profile and ``qam16_awgn_profile`` the profile without laser phase noise (interface chapter, section "Operating profiles"). The closed-form BER is 1.003e-03, and each row counts 2,048,088 bits.

.. list-table::
   :header-rows: 1

   * - Profile
     - Floating-point model, ratio to closed form
     - Bit-accurate model
     - Bit-accurate model, exact BPS distances
   * - acceptance (``qam16_awgn``)
     - 1.115 (2291 errors)
     - 1.157 (2378)
     - 1.150 (2363)
   * - without laser phase noise (``qam16_awgn_profile``)
     - 1.086 (2232)
     - 1.110 (2282)
     - 1.108 (2277)

On the channel of the ``awgn`` case (seeds 1 and 2, 18 superframes at the exact closed-form SNR of 16.543 dB, ``python3 dv/model/fixed_loss.py qam16_awgn_profile --superframes 18 --snr 16.543001085135664``) the bit-accurate model with the profile makes 9237 errors on 8,204,376 bits, 1.126 times the closed form, and the floating-point model makes 8839 errors on the same slots, 1.077 times. These are the slots and the count of the case. With the acceptance registers in place of the profile, the RTL of the ``awgn`` case (``make test``) was 14.6 % above the closed form.

With the profile the bit-accurate chain loses 2.2% against the floating-point model on the same slots of seeds 11 and 12, and 4.5% on the channel of the case. On seeds 11 and 12 exact BPS distances win back 0.2% of the loss, less than the noise of the count, so the distances were left at 5 bits and the loss lies elsewhere in the chain. The loss of the acceptance profile is 3.8%, of which the exact distances win back 0.6%.

Lower loop gains
~~~~~~~~~~~~~~~~

The floating-point model cannot judge loop gains below those of the profile, because its first frequency estimate is coarser than that of lds_foe and some lanes are lost in its first superframes. These gains were therefore run in the bit-accurate model on the same channel (``python3 dv/model/fixed_loss.py qam16_awgn_profile --superframes 6 --data-seed 11 --noise-seed 12 --model kp_shift=KP --model ki_shift=KI``), with the other registers of the profile.

==  ==  ======  ===================================
KP  KI  Errors  Bit-accurate ratio to closed form
==  ==  ======  ===================================
7   11  2282    1.110
6   12  2270    1.105
7   12  2256    1.098
8   12  2276    1.108
8   13  2268    1.104
==  ==  ======  ===================================

The rows differ by about 1%, which one channel of five counted superframes cannot resolve, so the profile was kept. None of them would bring the bit-accurate model within 10% of the closed form on this channel with a margin for the noise of the count. The floating-point model on the same slots lies between 1.077 and 1.088 for every row but KP 8 with KI 13, whose floating-point run loses lanes.

Per-stage location, earlier model
---------------------------------

The tables of this section were measured with a mixed back end that ran each stage of the bit-accurate back end either bit-accurate or in floating point, before the lock detector, the end check and the start after a lock were added to the bit-accurate model. That mixed back end no longer follows the bit-accurate model and was removed from ``fixed_loss.py``, so these figures cannot be repeated. A floating-point stage took the unrounded output of a floating-point stage before it, and a bit-accurate stage behind a floating-point one took its input rounded to the integer grid. A difference of 1% is about two to three standard deviations of the noise that near-threshold decisions add when any stage changes slightly.

The ``qam16_awgn`` case at 16.54 dB with the acceptance profile, LANES = 128, 65 superframes. The closed-form BER is 1.003e-03, and the floating-point model gave 1.106e-03 over the same stream, 1.102 times the closed form.

.. list-table::
   :header-rows: 1

   * - Stages
     - BER
     - Errors
     - Ratio to every stage in floating point
   * - every stage bit-accurate
     - 1.152e-03
     - 37245
     - 1.036
   * - every stage in floating point
     - 1.112e-03
     - 35952
     - 1.000
   * - only the PLL bit-accurate
     - 1.120e-03
     - 36197
     - 1.007
   * - only the BPS bit-accurate
     - 1.139e-03
     - 36809
     - 1.024
   * - only the skew equalizer bit-accurate
     - 1.123e-03
     - 36309
     - 1.010
   * - only the demapper bit-accurate
     - 1.120e-03
     - 36209
     - 1.007
   * - only the PLL in floating point
     - 1.144e-03
     - 36985
     - 1.029
   * - only the BPS in floating point
     - 1.129e-03
     - 36481
     - 1.015
   * - only the skew equalizer in floating point
     - 1.152e-03
     - 37236
     - 1.036
   * - only the demapper in floating point
     - 1.151e-03
     - 37214
     - 1.035

The BPS is the only stage whose loss stands clearly above the noise, 2.4% when it alone is bit-accurate and 2.1% when it alone is in floating point. Its distances are quantized to a sixteenth of the grid unit per component and to 5 bits after squaring (lds_bps chapter). With the distances computed exactly from the same rounded test vectors, the whole bit-accurate chain makes 1.7% fewer errors over 17 superframes (8633 instead of 8780). The PLL lanes cost 0.7% in both directions, about two standard deviations. Turning the skew equalizer or the demapper to floating point in the bit-accurate chain changes nothing, and their 0.7% to 1% as the only bit-accurate stage lies within the noise. No width or rounding in the PLL lanes, the skew equalizer or the demapper was found to cause a loss, and their widths were left unchanged. Every stage in floating point behind the bit-accurate front end gives 1.112e-03, against 1.106e-03 for the floating-point model, which also counts its first superframe.

Impaired 64-QAM
---------------

The ``qam64_impaired`` case at 25.58 dB, LANES = 128, 17 superframes, with the same mixed back end.

.. list-table::
   :header-rows: 1

   * - Stages
     - BER
     - Errors
     - Ratio to every stage bit-accurate
   * - every stage bit-accurate
     - 1.044e-03
     - 12043
     - 1.000
   * - every stage in floating point
     - 8.49e-04
     - 9803
     - 0.814
   * - only the PLL in floating point
     - 1.027e-03
     - 11858
     - 0.985
   * - only the BPS in floating point
     - 9.36e-04
     - 10808
     - 0.897
   * - only the skew equalizer in floating point
     - 1.032e-03
     - 11910
     - 0.989
   * - only the demapper in floating point
     - 1.029e-03
     - 11877
     - 0.986
   * - every stage bit-accurate, exact BPS distances
     - 9.42e-04
     - 10873
     - 0.903

In 64-QAM the mean squared distance at 25.58 dB is about 1.9 units of the 5-bit BPS distance, so the quantized distances lose about 10% of BER. Exact distances recover nearly all of the BPS share.

Bit-accurate against floating-point model
-----------------------------------------

The impaired cases at the SNR where the floating-point model gives a BER of 1e-3, LANES = 128, 17 superframes (2^20 symbols per polarization), from ``python3 dv/model/fixed_loss.py CASE --ratio --skip N``. The floating-point BER counts every data slot after its first superframe, as the ``top_lanes128`` testbench does. The bit-accurate BER counts the unerased data slots, either of every output superframe (N = 0) or after the first (N = 1). The last column compares both models on exactly the bit-accurate model's counted slots, which leaves out the floating-point model's first two superframes.

.. list-table::
   :header-rows: 1

   * - Case
     - Floating-point BER
     - Bit-accurate BER, every output superframe
     - Ratio
     - Bit-accurate BER, after the first output superframe
     - Ratio
     - Ratio on the same slots
     - Limit
   * - ``qam16_impaired``, 17.17 dB
     - 1.001e-03
     - 1.192e-03
     - 1.190
     - 1.076e-03
     - 1.075
     - 1.139
     - 1.2
   * - ``qam64_impaired``, 25.58 dB
     - 1.044e-03
     - 1.971e-03
     - 1.888
     - 1.044e-03
     - 1.000
     - 1.484
     - 1.35
   * - ``qpsk_impaired``, 10.43 dB
     - 9.90e-04
     - 9.06e-04
     - 0.916
     - 8.92e-04
     - 0.901
     - 1.063
     - 1.2

These figures were measured before the start after a lock took the FOE correction (lds_pll chapter) and were not repeated since. The first output superframe of the bit-accurate model was then the first superframe after lock, which started every integrator from zero and, in 64-QAM, carried 12,214 of the 24,257 errors. The interface erases that superframe, which the demapper did not yet do. The floating-point model has no lock and starts its trend one superframe earlier, so on the same slots the bit-accurate 64-QAM run also pays for its first superframe without a trend.
