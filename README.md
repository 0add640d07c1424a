# Porphyry-DMC

Porphyry-DMC is a dual-channel LPDDR4X memory controller for a 32-bit,
two-rank device at up to 3200 MT/s (12.8 GB/s peak). Four 128-bit AXI4 host
ports and an APB register port run on one controller clock, 400 MHz at the
top set point. Each channel ends at a DFI-style command-level PHY interface at
a 1:4 ratio, where commands and mode-register fields cross by name.

## Block diagram

```
  AXI4 s0..s3            APB
      |                   |
 +----v-----+        +----v-----+      +----------+
 | pdm_port | x4     | pdm_regs |----->| pdm_fsw  |  init and set points
 +----+-----+        +----+-----+      +----+-----+
      | lines per channel |  +--------------+ |
 +----v-----+             +->| pdm_ecc_mode | | sequencer commands
 | pdm_arb  | x2             +------+-------+ |
 +----+-----+  QoS, aging           |         |
 +----v-----------------------------v---------v----+
 | pdm_chan x2                                     |
 |  pdm_ecc (ECC line cache) --> pdm_sched         |
 |  pdm_sched --> pdm_dfi <-- pdm_refresh          |
 |      ^            |  ^  codec, merge lines      |
 |      +-- pdm_timing  +-- read return to ports   |
 +------------------+------------------------------+
                    | phy0_*, phy1_*
                  PHY (testbench model)
```

## Features

| Feature | State |
|---|---|
| Four AXI4 ports: INCR, WRAP, FIXED, narrow, sparse strobes, per-ID order, reorder buffer | implemented |
| QoS arbitration with per-port minimum and aging | implemented |
| 32-entry reordering scheduler with hazard tracking, batching, starvation bound | implemented |
| Read-modify-write for partial writes | implemented |
| Per-bank refresh, MR4 polling and derating, periodic ZQ | implemented |
| Register-triggered initialization into the boot set point | implemented |
| APB registers, DECERR and ECC logs, interrupt | implemented |
| Inline SECDED ECC over 64-bit words: carve-out, 16-line ECC line cache per channel, read-modify-write with poison, error counts and logs, ECC on and off with flush | implemented |
| Background scrubber | not yet implemented |
| Frequency switching between the four set points | not yet implemented |
| CA training | not yet implemented |

## Build and test

The test command is `make test`. The full per-landing check is `bash .ci/run`,
which installs the Python packages into `build/venv` and runs `make lint`,
`make test` and `make elab`. `make model` runs the Murphi models of the
channel ordering protocol, and `make synth` synthesizes the whole design with
the OpenROAD flow for ASAP7 and times it at the slow corner. Neither is part
of CI, because of their tools and run time.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, `pdm_top.f` (synthesis file list), `include/` (localparam files), `wrap/` (RAM, FIFO and reset wrappers), `sim/` (simulation models of the RAM macros, `macros.f`) |
| `dv/` | bound checkers, cocotb benches, PHY, LPDDR4X and transaction models, Murphi models |
| `doc/` | interface specification, scheduler, ordering models, verification plan, design review |
| `sw/` | C register header `pdm_regs.h` |
| `syn/` | Yosys structural check of the whole design, flow configuration, SDC and timing scripts of `make synth` |

## Measured results

The figures were measured by `make test`. The throughput case runs 20,000
cycles at 3200 MT/s of 64-byte bursts, two writes to one read with page
locality across the four ports, and counts data beats on both channels. With
ECC on the same traffic runs in `ecc_throughput_sp0`, which counts only the
beats of host lines, not those of ECC fills and write-backs.

| Figure | Target | Measured |
|---|---|---|
| Data-bus efficiency at 3200 MT/s, ECC off | 80 % | 93.4 % |
| Data-bus efficiency at 3200 MT/s, ECC on, host beats only | 68 % | 72.9 % |
| Page-hit read efficiency at 3200 MT/s | none | 99.2 % |

## Known issues

| Item | Reason |
|---|---|
| `refresh_mr4_under_traffic` and the refresh unit case `test_quarter_rate_sp3` fail (xfail) | At 400 MT/s the quarter refresh rate needs one REFPB per rank every 6 cycles. The engine plans one bank per rank at a time and spends about 17 cycles per REFPB, so the debt passes REF_CFG.POSTPONE under traffic. A version that closed a second bank ahead kept the debt in bounds but cut the 3200 MT/s throughput case from 93.4 % to 73.6 %, so it did not land. |
| Scheduler unit case `mixed_throughput_seeds` fails (xfail) | On the unit bench's own mixed traffic, two of three seeds give 79.9 % and 77.4 % column share over 20,000 cycles, so the batching margin is thin. The top-level throughput case is not affected. |
| Inline ECC, scrubber, frequency switching, CA training | Not yet implemented. The raw CA path idles, the CA delay taps are zero and `phy_freq_req` stays low. |
| Coverage, formal proofs, mutants, synthesis and layout | Not yet run. The scheduler's starvation bound is argued in `doc/scheduler.rst`, not proven. |
| No timing result | The arbiter grant path, the port's slot allocation path and the scheduler pick have not been timed. |
| Urgent refresh delay | A REFPB needs three cycles without a same-rank ACT or rank-wide command, so a scheduler that issues such commands every cycle to one rank can delay it. The URGENT to POSTPONE margin must cover this. |
| Read tracking depth | The 16-entry read tracking FIFO has no back-pressure and relies on the PHY read latency staying under 16 column slots. |
| MRR responses carry no source | Refresh is the only unit that issues MRR. |
| Register reads | STATUS and IRQ_STATUS are sampled in the APB setup phase, so a read is one cycle old. |
| Re-initialization | A second INIT_START does not drain traffic already in flight. |
| Port area | About 17,600 cells per port in a generic Yosys synthesis, most of them line-buffer flops. |
| Checks the tests cannot make | Reads of memory never written are undefined, so their data is not checked. On lines hit hard by every port the transaction model checks bytes, not line atomicity, until a quiet read settles the line. |
