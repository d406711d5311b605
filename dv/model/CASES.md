# Failing cases

A case gives the unit, the stimulus, the value the model expects from the unit page and the value seen at the ports of the RTL. A case leaves this file when the unit or its page is fixed and the test that found it passes.

| Unit | Stimulus | Expected | Seen | Test |
| --- | --- | --- | --- | --- |
