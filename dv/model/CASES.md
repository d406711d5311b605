# Failing cases

A case gives the unit, the stimulus, the value the model expects from the unit page and the value seen at the ports of the RTL. A case leaves this file when the unit or its page is fixed and the test that found it passes.

| Unit | Stimulus | Expected | Seen | Test |
| --- | --- | --- | --- | --- |
| MIMO update | MIMO_CTRL.INIT with INIT_SPIKE written before the first ADC word, CMA (MU_SHIFT 10) from word 0, LANES = 16 (`top_qpsk_init`) | model discards the update from output word 0, so mimo word 103 Y lane 0 is (312, −224) | (311, −224): the design applies the update from output word 0 at word 103, as it does without INIT | top_qpsk_init |
