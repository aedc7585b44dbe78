// Lint waivers for slang -Weverything. Each waiver has a reason on the line above it.
