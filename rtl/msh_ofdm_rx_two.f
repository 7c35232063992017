// Two-branch build: the default build with two antennas combined by maximum ratio
+define+MSH_ANTENNAS=2
-f rtl/msh_ofdm_rx.f
