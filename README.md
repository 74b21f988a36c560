# Schorl-FBC

Schorl-FBC is a fixed-rate frame-buffer compressor and decompressor for the
frame memory of a display driver IC. RGB at four pixels per clock is coded
3:1 or 4:1 into slices of exact size that decode independently, written to
frame memory over AXI4 and decoded back to a pixel stream.

The slice format is specified in `doc/format.rst`, the ports and registers in
`doc/interface.rst`. The design is being built unit by unit; this file lists
what works as it lands.

## Build and test

```
make lint test elab
```

`.ci/run` installs what the checks need and runs the same command. The tools
that run each step and their versions are listed in `tools/README.rst`.
