# Metope-DFE

Metope-DFE is a four-chain transmit digital front end for 5G NR radio units, written in
SystemVerilog for one 368.64 MHz clock. Each chain takes two carriers at 122.88 Msps,
upconverts and sums them, cancels their peaks in three stages and a clipper, interpolates to
737.28 Msps, predistorts with a double-buffered LUT actuator and drives its DAC port with two
samples per clock. One observation path captures the reference and feedback of one chain at a
time into a shared capture memory, which software exports over AXI4.

```
 carrier AXIS x2 --> DUC --> CFR (3 stages + clipper) --> HB x2 --> DPD --> OUT --> DAC port
 (per chain)          ^          ^ pulse banks              |        ^ LUT    |  PA enable, ramp
                      |          |                          |ref     |        |  PA fault
 APB --> CFG ---------+----------+--------------------------+--------+--------+
          | commands, irq                                   v        | tables
 feedback --> OBS (switch, DC, screen) --> writers --> CAPTURE MEMORY + ARBITER
                                                                |
                                                AXI4 manager (export, import)
```

## Status

This release builds the transmit path with crest reduction and PA protection, the register
file, and capture with export and table import. Time alignment, the adaptation engine and
the coefficient manager are not built yet. `doc/known_issues.rst`
lists what is missing and every test that fails.

Working now:

- APB4 register file with shadow, pending and committed configuration, commit at a carrier
  strobe with a marker that travels with the samples, PSLVERR on unmapped, read-only and
  refused accesses, event counters and interrupts.
- Two carriers per chain: polyphase interpolation by three with four bandwidth classes, 32-bit
  NCO, mixer, gain and sum, with underflow insertion and counting.
- CFR with three peak-cancellation stages of eight pulse generators each, double-buffered
  pulse banks imported over AXI, and a hard clipper, all at a fixed depth.
- Half-band interpolation by two and the eight-branch LUT predistorter with linear
  interpolation, double-buffered banks and bypass.
- Output gain with saturation, DAC valid and a fixed latency of 688 clocks in every mode.
- PA protection: peak and average power detectors, a gain ramp, and a ramp to zero within
  32 clocks of a PA fault or over-power event, with a latched fault and interrupt.
- Observation select with settle time, DC removal, capture writers, screening and
  drop/saturation marks.
- Capture memory of 2,048 words of 256 bits with slots, and an arbiter with a deadline stage,
  a windowed bandwidth regulator and a weighted round robin.
- AXI4 manager: capture export in INCR bursts that never cross 4 KB, and LUT and pulse
  table import.

## Layout

| folder | content |
|---|---|
| `rtl/` | the RTL, one folder per unit, with `mtp_dfe.f` (four chains) and `mtp_dfe_1ch.f` (one chain) |
| `dv/` | cocotb testbenches, the Python reference model (`dv/model`), the harness (`dv/harness`) and the mutant table |
| `doc/` | specification in reStructuredText, starting at `doc/index.rst` |
| `sw/` | register description and the generated C header `sw/include/mtp_dfe_regs.h` |
| `syn/` | elaboration checks and the per-unit timing script |
| `scripts/` | table and register generators, mutant runner |

## Build and test

The tools are Verilator 5, slang, Yosys with `read_slang`, and Python 3.11 with the packages
in `dv/requirements.txt`. The ASAP7 platform of the OpenROAD flow must be at `$FLOW_HOME` for
the macro views used by `make elab`.

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | every cocotb and model test under `dv/` through pytest |
| `make elab` | Yosys reads both builds and checks for latches, loops, undriven and multiply driven nets |
| `make timing` | per-unit synthesis and setup timing before layout (not part of CI) |
| `.ci/run` | installs the Python packages into a virtual environment and runs lint, elab, test and the mutants, ending with a count line |

The test command of CI is `bash .ci/run`.

## Measured results

Every figure below was measured by `make test` on the current RTL, in the test named.

| figure | target | measured | test |
|---|---|---|---|
| DUC image rejection, worst class | >= 60 dB | 71.4 dB (class 3) | `dv/units/duc`, `filter_response` |
| DUC passband ripple, worst class | <= 0.1 dB | 0.041 dB (class 3) | `dv/units/duc`, `filter_response` |
| NCO spurs | <= -80 dBc | -98.0 dBc | `dv/units/duc`, `nco_spurs` |
| image rejection at the DAC port | >= 60 dB | 71.7 dB | `dv/tests/test_top_transmit.py`, `image_rejection_and_nco_spurs` |
| carrier-to-DAC latency | fixed in every mode | 688 clocks in every mode tested, CFR stages included | `dv/tests/test_top_transmit.py`, `latency_*` |
| CFR PAR at 0.01% CCDF, two NR carriers | <= 7.0 dB | 6.87 dB | `dv/tests/test_top_cfr.py`, `par_and_evm_targets` |
| EVM per carrier after CFR | <= 3% | 1.53 to 2.45% | `dv/tests/test_top_cfr.py`, `par_and_evm_targets` |
| DAC output at zero after a PA fault at the pin | within 32 clocks | 22 clocks | `dv/tests/test_top_pa.py`, `pin_fault_mid_traffic` |
| DAC output at zero after a peak or average over-power | within 32 clocks | 27 and 31 clocks | `dv/tests/test_top_pa.py` |
| capture samples lost at full load | none | none | `dv/tests/test_top_capture.py`, `full_load_window_*` |
| export share per window at full load | within 2% of the window | exactly the budget in 20 windows of 256 and 5 of 4,096 | `dv/tests/test_top_capture.py`, `full_load_window_*` |

`make timing` synthesizes each unit on its own at the ASAP7 slow corner and times it with
OpenSTA against 2.713 ns. Every unit meets it, the CFR with the least slack (835 ps, one
pulse-tap multiply in a generator) and then the DUC (968 ps, one coefficient multiply). These figures are before layout, with no wire load and an ideal
clock, and paths between units are not timed.

The predistortion and robustness targets cannot be measured until the adaptation is built.
Layout has not been run, see `doc/known_issues.rst`.
