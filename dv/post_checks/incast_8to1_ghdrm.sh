#!/usr/bin/env bash
# usage: incast_8to1_lossless.sh CAPTURE
set -u
exec python3 dv/scripts/pfc_capture_check.py "$1" --pcap "$1.pcap"
