#!/usr/bin/env bash
# usage: pfc_rx_storm.sh CAPTURE
set -u
exec python3 dv/scripts/pfc_rx_check.py "$1"
