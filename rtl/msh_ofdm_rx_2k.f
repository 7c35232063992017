// Smallest build: 2K maximum transform, 8-bit ADC, 10-bit channel estimates
+define+MSH_MAX_FFT_LOG2=11
+define+MSH_ADC_W=8
+define+MSH_CE_W=10
-f rtl/msh_ofdm_rx.f
