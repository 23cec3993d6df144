#!/usr/bin/env bash
# Simulator wrapper of the fault simulation: one thread per run, builds kept in FAULTSIM_CACHE
set -euo pipefail
# A run of the loaded frame costs about a third with the build kept, and the replays are many
# short runs side by side, so each takes one thread.
exec poppy sim --threads 1 --cache "${FAULTSIM_CACHE:?FAULTSIM_CACHE must name a folder}" "$@"
