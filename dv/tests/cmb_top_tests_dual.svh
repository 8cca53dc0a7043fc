// Top-level tests of the two-channel build, included into the testbench top
