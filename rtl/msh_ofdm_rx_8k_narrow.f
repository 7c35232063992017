// 8K maximum transform, 8-bit ADC, 10-bit channel estimates
+define+MSH_MAX_FFT_LOG2=13
+define+MSH_ADC_W=8
+define+MSH_CE_W=10
-f rtl/msh_ofdm_rx.f
