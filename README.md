# Fukui-NBLDPC

Fukui-NBLDPC is a row-parallel layered decoder for quasi-cyclic non-binary LDPC
codes over GF(32) and GF(64). It uses the modified trellis min-max algorithm
with check-node messages compressed to their L most reliable entries,
delta-domain a posteriori updates and layer-level early termination. It
decodes one layer a clock at 96 MHz on IHP SG13G2, and its latency from the
last input beat to the first output beat is a fixed function of the code and
the terminating layer.

```
            APB4                                   
              |                                    
        +-----v------+  code slots, frame ring     
        |  fk_seq    |--------------------------+  
        | registers  |  layer descriptors (S0)  |  
        | issue,     |-----------+              |  
        | scoreboard |           |              |  
        +-----^------+           v              v  
 s_axis  +----+------+   +---------------+  +------------+
 ------->| fk_ingest |-->| fk_vn_lane x Nb|->| fk_cn_unit |
 channel | 2 slots   |S2 | recover, 1-MF, |S4| 2-MF, L-MF,|
 values  +-----------+   | N2D, scale     |  | compressor |
                         +-------^-------+  +-----+------+
                                 | S2             | S7
                         +-------+--------+  +----v--------+
                         | fk_llr_update  |<-| fk_cn_store |
                         | a posteriori   |S7+-------------+
                         | memory, update |
                         +-------+--------+
                                 | S8
                         +-------v--------+       m_axis
                         | fk_term_out    |------------->
                         | stop, decisions|  decisions,
                         | output, status |  status beat
                         +----------------+
```

## Features

- Two builds from one source: gf32 (Z = 31, up to 30 x 4 circulants, L = 4,
  bit LLRs on a 128-bit stream) and gf64 (Z = 63, up to 16 x 4, L = 8, 64
  symbol metrics on a 384-bit stream). Decisions and a status word leave on a
  128-bit stream.
- Two code slots loaded over APB and selected per frame, with Imax and tau.
- Compressed CN messages (4L + Nb fields a row), two-stage two-minimum finder,
  delta-domain LLR update, and termination after tau consecutive valid layers.
- Input buffering of the next frame during decoding, frame errors reported in
  order, and backpressure on both streams, with register slices at the output
  stream and the gf32 input.
- Bound checkers with concurrent assertions on every unit and on the ports,
  and formal proofs of the hazard scoreboard and of frame order.

The specification is in `doc/`: the interface (`doc/interface.rst`), the
bit-exact decoding algorithm (`doc/algorithm.rst`), the microarchitecture
(`doc/microarchitecture.rst`), the design review (`doc/design_review.rst`)
and the verification plan and its figures (`doc/verification.rst`).
Software sees the block through `sw/fk_nbldpc_regs.h`.

## Commands

| Command | What it does |
| --- | --- |
| `make test VARIANT=gf32 SEED=11` | CN unit testbench, the top-level testbench with every layer compared with the C reference model over DPI, and the model's self-tests |
| `make lint` | Verilator `-Wall` and slang on both builds, with and without the bound checkers |
| `make elab` | The synthesis tool's design lint on both builds |
| `make coverage` | Line, branch and cover-point figures from the data of the `make test` runs of both builds |
| `make formal` | SymbiYosys proofs of the scoreboard, input frame order and output order and latency, at a small size |
| `make mutants` | The thirty deliberate faults of `dv/mutants/table.rst`, each against its test |
| `make sim-event VARIANT=gf32` | Top-level tests with every bound checker in the event-driven simulator |
| `make synth` | Synthesis and timing of both builds at 96 MHz, slow corner |
| `make fer VARIANT=gf32 EBN0=3.0:0.25:4.5 FRAMES=20000` | The bit-exact C model on BPSK over AWGN beside a floating-point min-max decoder |
| `make rtlfer VARIANT=gf64 EBN0=3.5 FRAMES=300` | The RTL on noisy frames, with mismatches, iterations per frame and worst latency |
| `python3 model/mkcode.py --q 32 --cols 30 --rows 4 -o codes/r087.json` | Builds a code table with galois |

`.ci/run` installs what it needs, checks the tools (`make check-tools`) and
runs lint, test (both builds), elab, coverage, formal and mutants. The tools
behind each step, and their versions, are listed in `tools/README.rst`.

## Measured results

Latency runs from the cycle the last input beat is accepted to the cycle the
first output beat is valid, with the sink ready, on the full codes
(`dv/tests/cases/*/full.json`, 30 x 4 and 16 x 4) at Imax = 8.

| Figure | gf32 | gf64 | Target |
| --- | --- | --- | --- |
| Worst latency, frames running all 8 iterations (`make test`, test `full8`) | 1,193 cycles | 2,115 cycles | 1,300 / 2,400 |
| Worst latency in any test at Imax 8 or less (`make test`, test `stall` for gf64) | 1,193 cycles | 2,163 cycles | 1,300 / 2,400 |
| Latency equal to the formula of the interface specification (`make test`) | every frame | every frame | every frame |
| Back-to-back frame period at Imax = 8 (`make test`, test `full8`) | 1,180 cycles, 378 Mb/s | 2,102 cycles, 276 Mb/s | 330 Mb/s (gf32) |
| gf64 at 16 x 2 (`make test-top VARIANT=gf64 TB_CODES=dv/tests/cases/gf64/m2 TESTS=full8`), measured before the timing rebalance and not run since | | 1,047 cycles worst latency, 1,034 cycles a frame, 561 Mb/s | |
| Top-level tests, every layer compared with the model (`make test`) | 19 of 19 | 19 of 19 | |
| CN unit testbench against the model (`make test`, `test-cn`) | 8,282 checks | 8,282 checks | |
| `make rtlfer VARIANT=gf32` and `make rtlfer VARIANT=gf64`, default points, 200 frames each, full codes of the test cases | 0 mismatches; FER 1.00, 0.63 and 0.005, 8.00, 7.30 and 3.75 iterations a frame at 3.5, 4.0 and 4.5 dB; worst latency 1,193 | 0 mismatches; FER 0.83, 0 and 0, 7.86, 4.05 and 3.00 iterations a frame at 1.0, 1.5 and 2.0 dB; worst latency 2,115 | |

The error-rate figures use `codes/r087.json` (gf32, 30 x 4) and
`codes/r075.json` (gf64, 16 x 4), Imax = 8 and tau = M, with the crossing of
FER 1e-2 interpolated on the logarithm of the FER between points.

| Figure | gf32 | gf64 | Target |
| --- | --- | --- | --- |
| Eb/N0 at FER 1e-2, fixed-point model / floating point, 20,000 frames a point (`make fer VARIANT=gf32 EBN0=3.0:0.25:4.5 FRAMES=20000`, `make fer VARIANT=gf64 EBN0=1.0:0.25:1.5 FRAMES=20000`) | 4.39 / 4.14 dB, gap 0.25 dB | 1.43 / 1.08 dB, gap 0.35 dB | gap of 0.2 dB or less |
| The same, 2,000 (gf32) and 1,000 (gf64) frames a point (`make fer VARIANT=gf32 EBN0=4.0:0.125:4.5 FRAMES=2000`, `make fer VARIANT=gf64 EBN0=1.0:0.25:1.5 FRAMES=1000`) | 4.40 / 4.15 dB, gap 0.25 dB | 1.47 / 1.10 dB, gap 0.37 dB | gap of 0.2 dB or less |
| Average iterations a frame at 4.25 dB, fixed point / floating point (20,000 frames) | 5.2 / 2.5 | | |

The fixed-point decoder counts iterations up to its terminating layer, which
at tau = M lies one iteration of valid layers past convergence. The
floating-point decoder stops at the end of the first iteration whose
decisions satisfy every check.

| Figure (`make synth`, slow corner, 96 MHz) | gf32 | gf64 | Target |
| --- | --- | --- | --- |
| Worst setup slack after repair, layout estimate, against the clock | +1.01 ns | +0.31 ns | 0 or more, with 1 ns left for layout |
| Worst setup slack before repair, netlist as written, with the 1 ns margin held back | -2.64 ns | -2.03 ns | |
| Critical path after repair | VN lane S3 (`group_winner_s3` to `vn_cn_v2c_s4`) | VN lane S2 (`first_s2` to `group_winner_s3`) | |
| Cells (registers), area | 2.08 M (357 k), 34.0 mm² | 3.04 M (554 k), 60.8 mm² | |

The synthesis constraints hold 1 ns of the period back as setup uncertainty,
so that a path that meets there keeps that much for layout. The paths that
miss before repair are the first-touch read of the gf32 input slots
(`read_lane_addr_s1` to `ingest_vn_llr_s2`, a 31-to-1 word select per lane),
the a posteriori read into the gf64 VN lane's S2, and the VN lane's S3. These
are logic paths, not pure fan-out nets, and they meet only after the tool's
repair (see the known issues).

| Figure | gf32 | gf64 | Target |
| --- | --- | --- | --- |
| Line and branch coverage of the design (`make coverage`) | 98.6 % / 99.6 % | 98.6 % / 98.9 % | 90 % each |
| Test-plan cover points hit (`make coverage`) | all but three, listed in `doc/verification.rst` | | every point hit or listed |
| Formal proofs (`make formal`) | scoreboard, input frame order and output order and latency, all complete proofs at one small size | | |
| Mutants (`make mutants`) | 26 of 30 killed, 2 proved equivalent, 2 waived | | at most 2 waived |
| `.ci/run` on a clean clone, 8 cores | 33 minutes, all eleven steps passed | | 30 minutes |

## Known issues

Each line gives the issue and its reason. Nothing listed here fails CI.

- The fixed-point model misses the error-rate target. With 20,000 frames a
  point, gf32 crosses FER 1e-2 0.25 dB after the floating-point decoder (4.39
  against 4.14 dB, `make fer VARIANT=gf32 EBN0=3.0:0.25:4.5 FRAMES=20000`),
  and gf64 0.35 dB after it (1.43 against 1.08 dB, the same run at 1.0 to
  1.5 dB). The value outside the compressed set was tried as the paper's
  E_L, as entry L's value for each lane (kept), and as that value plus a
  constant. The channel scale, the width of Q', the rounding of the scale and
  E of two-deviation entries were swept too (the fixed-point choices section
  of the decoding-algorithm chapter). Only the gf32 channel scale of three
  times the bit LLR was kept, which narrowed the gf32 gap from 0.28 dB. The
  sweeps point to the compression of the messages to L entries as the limit.
- gf64 keeps 0.31 ns of setup slack after the synthesis tool's repair, not the
  1 ns that layout needs (`make synth`). The path is the VN lane's S2: the
  a posteriori or first-touch word select, L - R, and the group minima of the
  1-MF, with the VN lane's S3 close behind. Two rebalances of the lane were
  made (all-pairs compares with one-hot selects, then a copy of the
  first-touch flag per group and the scale before the permute, which was
  worse and was not kept).
- Before the tool's repair the netlists miss by 2.64 ns (gf32, the
  first-touch read of the input slots) and 2.03 ns (gf64, the VN lane's S2).
  These are logic paths, not pure fan-out nets.
- `s_axis_tready` depends on `s_axis_tlast` in the same cycle, because a tlast
  beat must be refused while its frame cannot start. The ingest's own
  sequence counter still takes the input handshake into its carry chain
  (1.4 ns of slack before repair in a synthesis of the stream units alone).
- Place and route, equivalence of the netlists, gate-level simulation and
  the X-start reset check of the netlist have not been run (`make pnr` does
  not exist yet). The SRAM macro stand-ins used by synthesis have not been
  simulated.
- `.ci/run` took 33 minutes against an aim of 30, on a machine that was also
  running synthesis and error-rate runs. The four Verilator builds of the
  full design (two for the tests, two for the mutants) take about 20 minutes
  each when run side by side.
- Mutant rows m13 and m36 are waived: each changes the reset value of an
  enable of registers that have no reset, and no port shows the difference
  (found by reading the code, not proved). Rows m17 and m24 are proved
  equivalent on the scaler alone. The proof on the whole bit store did not
  finish.
- No test sets TAU below M on a noisy frame and checks that CONVERGED may
  then come with a failing check, as the interface specification now says.
- The interface specification does not say whether a GEOM write in the cycle
  of a first beat on that slot changes that frame's beat count. No test
  covers it.
- The cover point of a two-cycle scoreboard stall is not hit, because no code
  of the test cases has such a block-row boundary.
- The formal proofs run at one small size (GF(8), Z = 5, four lanes). The
  ingest proof checks the stored symbol against the store's write port, not
  against `s_axis_tdata`, no proof covers the gf64 metric store, and the
  latency proof covers the output side only.
- The synthesis tool warns (MAP-008) of a multiplexer in front of a register
  it takes for a synchronizer. Its source has not been found.
- Area is 34.0 mm² (gf32) and 60.8 mm² (gf64), mostly flops of the
  a posteriori memory and input slots, which the microarchitecture keeps in
  flops so a read sees a same-edge write.
