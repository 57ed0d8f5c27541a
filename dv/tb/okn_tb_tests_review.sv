// Top-level tests of the design review cases.
