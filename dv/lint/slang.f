// Lint waivers for slang

// The RAM macro models are simulation-only stand-ins for black boxes, and only their ports are checked.
--suppress-warnings dv/macros/*
