# Alliston-IPsec

Alliston-IPsec is an inline ESP tunnel engine for a 2.5 Gb/s full-duplex
secure gateway. It encrypts plain IPv4 packets from the LAN into ESP tunnel
packets under AES-128-GCM or AES-256-GCM, fragments them to the modem's MTU,
and checks, decrypts and strips ESP packets coming back. It is written in
Verilog-2005 for one 80 MHz clock on IHP SG13G2.

```
              +--------+  ESP   +---------------------+ ESP+ICV +--------+
 red in ----->| al_enc |------->| al_gcm   out path   |-------->| al_frg |----> black out
 (tuser = SA) +--------+        |  8 AES lanes        |         +--------+
                 |   \ outer header FIFO ------------------------->^
              +--------+        |  dispatcher         |      +------------+
              | al_sad |<-- H --|  GHASH per direction|      | al_pwr_csr |<--> APB, irq
              +--------+        |                     |      |  stats     |----> exception
                 |              |   in path           |      +------------+
              +--------+ IPv4 +--------+  ESP, job    |
 black in --->| al_ras |----->| al_dec |------------->|
              +--------+      |        |<-------------+ plaintext and tag
 red out <--------------------+--------+
 (tuser = SA)
```

## Features on main

STATUS_FEATURES

## Running

The checks need Verilator 5, slang, Yosys with read_slang, a C++17
compiler and OpenSSL's libcrypto headers (Debian package libssl-dev).

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole design |
| `make elab` | Yosys reads the whole design and checks for latches, loops and driver faults |
| `make test SEED=7` | every unit testbench, then every top-level test, on a fixed seed |
| `make model` | the Murphi models of the replay rules (needs the Debian package rumur; not in CI) |
| `make model-selftest` | the C++ reference model against known answers |
| `make synth` | synthesis onto IHP SG13G2 and static timing at the slow and fast corners (not in CI) |

CI runs `.ci/run`, which installs what is missing and then runs
`make lint elab` and `make test SEED=7`.

## Measured results

STATUS_RESULTS

## Known issues

See [doc/known_issues.rst](doc/known_issues.rst).

## Documents

- [doc/interface.rst](doc/interface.rst): ports, registers, packet formats and rules
- [doc/units.rst](doc/units.rst): the signals between the units
- [doc/design_review.rst](doc/design_review.rst): faults found in review and their tests
- [doc/replay_model.rst](doc/replay_model.rst): the Murphi models of the replay rules
- [sw/al_regs.h](sw/al_regs.h): the register map for software
