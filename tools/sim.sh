#!/usr/bin/env bash
# Simulator wrapper: takes the words of a simulation run and runs it
set -euo pipefail
exec poppy sim "$@"
