# Litmus tests

## 1 Design

Each file in this folder holds one litmus test for the four-hart bench
(tb_mp). The bench reads the file at run time, given as `+litmus=<path>`, so
a new test needs no new code. Every file of this folder gets a run named
`mp_litmus_<name>` in dv/tests.mk, with a `+` of the file name written as `p`.
The expected outcomes are taken from the RVWMO memory model of the RISC-V
unprivileged specification and its litmus tests, never from the design.

A run repeats the test for `+iterations` instances, `+instances` of them side
by side on disjoint locations, with each hart interleaving its part of every
instance at random. Locations take new lines in random sets, and one in five
shares a line with an earlier location and about one in seven shares its set.
The L2 latency of each batch is drawn from 3 to 60 cycles.

Before each batch every location is given one of the starting states listed
below, drawn per location unless `+warm=<state>` fixes it (`+warm=mixed` is
the default).

| State | Weight | Warm-up |
|---|---|---|
| `random` | 45 % | each hart reads the location with probability 1/2, writes the other half of its doubleword with 15 % and reads up to ten lines of its set with 10 % |
| `shared` | 20 % | every hart reads it, so the line is in S everywhere |
| `owned` | 15 % | one hart that writes the location in the test writes the other half, so it holds the line in M |
| `untouched` | 10 % | nobody touches it |
| `evicted` | 10 % | as owned, then that hart reads ten other lines of the set |

In one instance in four every location is `ordered` instead. A hart then reads
the locations that it loads after its first read (load, LR or AMO) of the
test, so that read misses while the later loads hit and can complete ahead of
it. This is the load-load reordering that the relaxed outcomes of MP, IRIW, WRC
and ISA2 need, and that an aq bit must prevent.

The start of the batch is drawn as listed below. Each choice can be fixed by
its plusarg.

| Plusarg | Default | Effect |
|---|---|---|
| `+start=tight\|wide\|mixed` | mixed, 1/2 each | tight starts every hart within four cycles, wide after its own delay of up to 40 cycles plus three times the latency |
| `+hold=<per mille>` | 400 | chance that a hart sends no L2 request for one latency to four latencies plus 20 cycles after its start, so that its misses are served after the requests of the others |
| `+prestore=<per mille>` | 300 | chance that a hart first stores to the free half of about half of the locations that it writes after its first store, so that a later store of the test can merge into an older store buffer entry and reach memory ahead of an earlier store |

The first time a relaxed or forbidden outcome is seen, the log names the
locations of that instance with the state of each and the start of its batch.

## 2 File format

A file is read line by line. A `#` starts a comment, and words are separated
by blanks. The statements are listed below in the order in which they must
appear.

| Statement | Meaning |
|---|---|
| `locations x y` | names the locations, each a 32-bit word |
| `hart N` | the ops below belong to hart N (0 to 3) |
| op lines | one op each, in program order |
| `observe r0 r1 x` | the registers, and the locations whose final value is part of the outcome |
| `forbidden r0=1 r1=0` | an outcome that the memory model forbids |
| `relaxed r0=1 r1=0` | an outcome that the model allows but sequential consistency does not |

An outcome line may name only some of the observed names, and then matches
every outcome that agrees on those. An outcome that matches no line is counted
as allowed. Several forbidden and relaxed lines may be given.

The ops are listed below. Suffixes `.aq`, `.rl` and `.aqrl` are accepted on
LR, SC and AMOs, and `.w` is accepted and ignored, as every access is a word.

| Op | Operands | Register receives |
|---|---|---|
| `lw` | register, location | the value read |
| `sw` | location, value | |
| `lr` | register, location | the value read |
| `sc` | register, location, value | 0 on success, 1 on failure |
| `amoswap`, `amoadd`, `amoxor`, `amoand`, `amoor`, `amomin`, `amomax`, `amominu`, `amomaxu` | register, location, value | the old value |
| `fence` | predecessor set, successor set, each of the letters `iorw` | |
| `fence.tso` | none | |

Register `x0` discards the result. Any other register name may be used once
per file.

## 3 Values

A value in a file names a write rather than giving its data. The bench gives
every store, SC and AMO fresh data, so that each read can be traced to the
write it read. A read that returns the initial data reads as 0, and one that
returns the data of the write named n reads as n. The write of an AMO is named
by the value on its line, and its data is computed from the old value and the
operand after the instance completes.

An AMO other than `amoswap`, `amoadd` and `amoxor` can leave the data it read
in place, and a read of that data is then ambiguous. A read that matches no
write or more than one is unclassified, and fails the run like a forbidden
outcome, so such AMOs should be placed where no hart reads their location
afterwards.

## 4 Results

A forbidden or unclassified outcome fails the run. At the end each run prints
its table on lines starting with `LITMUS`, as listed below.

| Line | Fields |
|---|---|
| `LITMUS \| test \| iterations \| n \| file` | instances run |
| `LITMUS \| test \| outcome \| outcome \| count \| class` | one per outcome seen, class allowed, relaxed, forbidden or unclassified |
| `LITMUS \| test \| forbidden \| outcome \| count` | one per forbidden line |
| `LITMUS \| test \| relaxed \| outcome \| count` | one per relaxed line, 0 if it was not seen |

dv/mp/litmus_table.py gathers these lines from the logs of the runs into one
table, and exits with 1 if a run left no table or showed a forbidden or
unclassified outcome.
