#!/usr/bin/env bash
# Install the Spike reference simulator into build/tb/venv
set -euo pipefail
cd "$(dirname "$0")/../.."

SPIKE_VERSION=0.0.5.dev20
VENV=build/tb/venv

# Reuse an existing install of the right version
installed=$("$VENV/bin/pip" show spike 2>/dev/null | sed -n 's/^Version: //p' || true)
if [ -x "$VENV/bin/spike" ] && [ "$installed" = "$SPIKE_VERSION" ]; then
  echo "install_spike: spike $SPIKE_VERSION already in $VENV"
else
  # The package has wheels for CPython 3.8 to 3.12 only
  python=""
  for candidate in python3.12 python3.11 python3.10 python3.9 python3.8 python3; do
    if command -v "$candidate" >/dev/null && "$candidate" -c \
      'import sys, venv; sys.exit(not (3, 8) <= sys.version_info[:2] <= (3, 12))' 2>/dev/null; then
      python=$candidate
      break
    fi
  done
  if [ -z "$python" ]; then
    echo "install_spike: no Python 3.8 to 3.12 with venv found"
    exit 1
  fi
  echo "install_spike: installing spike $SPIKE_VERSION into $VENV with $python"
  rm -rf "$VENV"
  "$python" -m venv "$VENV"
  "$VENV/bin/pip" install --quiet "spike==$SPIKE_VERSION"
fi

# Spike compiles its device tree with dtc at start-up
if ! command -v dtc >/dev/null; then
  echo "install_spike: dtc missing (Debian package device-tree-compiler)"
  exit 1
fi
if ! banner=$("$VENV/bin/spike" --help 2>&1); then
  echo "install_spike: spike does not run: $banner"
  exit 1
fi
echo "install_spike: ${banner%%$'\n'*}"
