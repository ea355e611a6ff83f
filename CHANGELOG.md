# Change log

- 1.0: first release of the four-chain transmit DFE with every unit of the requirements, and the verification, synthesis and layout results in the README.
- 1.1: a fine delay search that minimizes the NMSE, a judge that allows for the scatter of the NMSE from capture to capture, an abort for every cause that a job's chain meets before the manager takes it, a commit that sees the manager's bank write-back of its own clock, no adaptation started on an invalid LUT bank, one shared floating-point rounding stage, a faster CI run and `make synth`, more unit layouts and gate-level checks unit by unit, with `make pnr` not yet passing on every unit.
