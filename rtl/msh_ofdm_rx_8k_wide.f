// 8K maximum transform, 12-bit ADC, 14-bit channel estimates
+define+MSH_MAX_FFT_LOG2=13
+define+MSH_ADC_W=12
+define+MSH_CE_W=14
-f rtl/msh_ofdm_rx.f
