`verilator_config

// Resets in "disable iff" and in immediate assertions count as synchronous
// uses. This file is read only with the assertions in. The lint pass with
// SYNTHESIS defined runs without it, so a real synchronous use still fails.
lint_off -rule SYNCASYNCNET
