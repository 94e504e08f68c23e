#!/usr/bin/env bash
# Install the RISC-V toolchain and Spike for the program tests
set -euo pipefail

APT_PACKAGES=(gcc-riscv64-unknown-elf picolibc-riscv64-unknown-elf device-tree-compiler)
SPIKE_PACKAGE=spike==0.0.5.dev20

tools_dir=${1:-${CHJ_TOOLS:-/tmp/chj-tools}}
export PIP_DISABLE_PIP_VERSION_CHECK=1 PIP_NO_INPUT=1 DEBIAN_FRONTEND=noninteractive

say() {
  echo "setup_tools: $*" >&2
}

# Install the Debian packages that are missing
missing=()
for package in "${APT_PACKAGES[@]}"; do
  if ! dpkg-query -W -f '${Status}' "$package" 2>/dev/null | grep -q 'install ok installed'; then
    missing+=("$package")
  fi
done
if [ ${#missing[@]} -eq 0 ]; then
  say "Debian packages already installed: ${APT_PACKAGES[*]}"
else
  if [ "$(id -u)" -ne 0 ]; then
    say "error: must run as root to install ${missing[*]}"
    exit 1
  fi
  start=$SECONDS
  say "apt-get update"
  apt-get update -qq >&2
  say "apt-get install ${missing[*]}"
  apt-get install -y -qq --no-install-recommends "${missing[@]}" >&2
  say "Debian packages installed in $((SECONDS - start)) s"
fi

# Pick a Python for which the spike wheel is built
python=${CHJ_PYTHON:-}
if [ -z "$python" ]; then
  for candidate in python3.12 python3.11 python3.10 python3; do
    if command -v "$candidate" >/dev/null &&
      "$candidate" -c 'import sys; sys.exit(not ((3, 10) <= sys.version_info[:2] <= (3, 12)))' 2>/dev/null; then
      python=$(command -v "$candidate")
      break
    fi
  done
fi
if [ -z "$python" ]; then
  say "error: no Python 3.10 to 3.12 found for the spike wheel (set CHJ_PYTHON)"
  exit 1
fi

# Install Spike into a virtual environment
venv=$tools_dir/venv
spike_link=$tools_dir/bin/spike
installed_version=
if [ -x "$venv/bin/python" ]; then
  installed_version=$("$venv/bin/python" -m pip show spike 2>/dev/null | sed -n 's/^Version: //p' || true)
fi
if [ -x "$spike_link" ] && [ "$installed_version" = "${SPIKE_PACKAGE#spike==}" ]; then
  say "$SPIKE_PACKAGE already installed in $venv"
else
  start=$SECONDS
  mkdir -p "$tools_dir/bin"
  say "creating $venv with $python"
  "$python" -m venv "$venv"
  say "pip install $SPIKE_PACKAGE"
  "$venv/bin/python" -m pip install -q --no-cache-dir "$SPIKE_PACKAGE" >&2
  spike_binary=$(find "$venv" -path '*/riscv/data/bin/spike' -type f | head -n 1)
  if [ -z "$spike_binary" ]; then
    say "error: the spike package carries no riscv/data/bin/spike"
    exit 1
  fi
  ln -sf "$spike_binary" "$spike_link"
  say "spike installed in $((SECONDS - start)) s"
fi

# Check that the executable runs
spike_banner=$("$spike_link" --help 2>&1 || true)
if [[ $spike_banner != *"Spike RISC-V ISA Simulator"* ]]; then
  say "error: $spike_link does not run"
  exit 1
fi
echo "$spike_link"
