# Snowpack-PMC

Snowpack-PMC is the power-capping and droop-response controller of a 64-core
server part: nine voltage-frequency domains (eight clusters of eight cores and
the uncore), 128 timing-margin monitors, 144 thermal sensors and package limits
from 5 W to 500 W, on one 400 MHz clock. It is written in SystemVerilog for the
ASAP7 reference flow. The specification is `doc/interface.rst`.

## Block diagram

```
                 APB4                        irq
                  |                           ^
            +-----v---------------------------+---------------------------+
            |               pmc_reg (registers, tables, commits)          |
            +--+---------+---------+---------+---------+---------+--------+
               |         |         |         |         |         |
telemetry  +---v---+ +---v---+ +---v---+ +---v---+ +---v---+
AXI-S ---->|pmc_evt|>|pmc_pwe|>|pmc_lim|>|pmc_bud|>|pmc_seq|---> regulator, dividers
           +-------+ +-+---^-+ +-^---^-+ +---^---+ +---+---+
          interval <---+   |     |   +- alert  |       v
          broadcast        |     |             |   +-------+
thermal    +-------+       |     |   hot set   |   |pmc_acc|
AXI-S ---->|pmc_tsn|-------+-----+-------------+   +-------+
           +---+---+ temperatures
               +--> critical trip
monitor    +-------+ flags +-------+
codes ---->|pmc_cpm|------>|pmc_drp|---> skip ratios, throttles
           +-------+       +-------+
```

## Features

FEATURES_PLACEHOLDER

## Use

| Command | What it does |
| --- | --- |
| `bash .ci/run` | installs the tools and Python packages, then runs `make lint test elab` |
| `make lint` | Verilator `-Wall` and slang on every shipped file list |
| `make test` | unit and top-level cocotb tests on Verilator |
| `make elab` | Yosys elaboration of the whole design with latch, loop and driver checks |
| `make formal` | SymbiYosys proofs |
| `make mutants` | mutant runs from `dv/mutants/mutants.tsv` |

The test command is `make lint test elab`.

## Measured results

RESULTS_PLACEHOLDER

## Known issues

KNOWN_PLACEHOLDER
