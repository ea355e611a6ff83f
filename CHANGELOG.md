# Change log

- 1.0: first release of the four-chain transmit DFE with every unit of the requirements, and the verification, synthesis and layout results in the README.
- 1.1: a fine delay search that minimizes the NMSE, a judge that allows for the scatter of the NMSE from capture to capture, an abort for every cause that a job's chain meets before the manager takes it, a commit that sees the manager's bank write-back of its own clock, no adaptation started on an invalid LUT bank, one shared floating-point rounding stage, a faster CI run and `make synth`, more unit layouts and gate-level checks unit by unit, with `make pnr` not yet passing on every unit.
- After 1.1 (not released): the transmit path of the 400 MHz mode, in which two chains of a pair run as one wide chain with an imported LUT, on the four-chain build and a new two-chain build; a length for each pulse bank and a peak queue in every CFR stage; a PA fault path of at most 16 clocks in both modes; bank proofs of a wide pair, whose comparisons of the two halves also run as top-level assertions; an NMSE standard error of sqrt((r^2 + 2 r x) / count), with which the judge, against a grown baseline of 2,048-sample captures, accepts a bank 3 dB better within two captures but also accepts an unchanged bank in about one chain in five (22% clean, 19% mixed at 12 sigma), so the two top-level hold cases now put a bank at the 1 dB limit under trial instead of the unchanged bank, because the hold rule concerns trials the judge cannot decide; mutant runs that start with the case that caught them and cheaper Python paths in the top-level tests, so that the CI run fits two hours on 2 cores; an output-stage saturation event that carries the number of saturated samples (0 to 2), where the event counter had added the two per-sample flags as a number, with tests on both builds and a wide pair; a chain model that counts no saturation on the pairs of a disabled chain; `make synth` of both builds and layouts of the units the mode changed on the current RTL.
