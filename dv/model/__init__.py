"""Transaction-level reference model of the receiver: transmitter, channel, tuner and ADC, and a
floating-point reference receiver."""
