#!/usr/bin/env bash
# =============================================================================
# quality.sh : RGB PSNR of the test image set through the model
# =============================================================================

set -euo pipefail

# Image size, then register settings for the model such as other tables
size=${1:-1920x1080}
settings=${2:-}
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-$root/build}
work=$build/quality/$size
tool=$build/model/sch_fbc
python=${PYTHON:-python3}

# Model and image set
make -s -C "$root" -f dv/model/model.mk BUILD="$build" "$tool"
"$python" "$root/dv/tests/cases/make_images.py" --quiet --size "$size" "$work/images"
manifest=$work/images/manifest.tsv

# Round trips, one job per image and rate
rm -rf "$work/6bpp" "$work/8bpp" "$work/10bpp"
mkdir -p "$work/6bpp" "$work/8bpp" "$work/10bpp"
jobs=()
failed=0
run() {
  local rate=$1
  local file=$2
  "$tool" roundtrip --cfg "bpp=$rate,slice_h=auto,threads=1${settings:+,$settings}" \
    "$work/images/$file" "$work/${rate}bpp/$file" &
  jobs+=($!)
  if ((${#jobs[@]} >= $(nproc))); then
    wait "${jobs[0]}" || failed=1
    jobs=("${jobs[@]:1}")
  fi
}
while IFS=$'\t' read -r name file depth kind source; do
  [[ $name == name ]] && continue
  if [[ $depth == 8 ]]; then
    run 6 "$file"
    run 8 "$file"
  else
    run 10 "$file"
  fi
done <"$manifest"
for job in "${jobs[@]}"; do
  wait "$job" || failed=1
done
if ((failed)); then
  echo "quality.sh: a round trip failed" >&2
  exit 1
fi

# Figures against the requirement
status=0
echo "8-bit images at 6 bpp"
"$python" "$root/dv/tests/psnr.py" --depth 8 --min-8bit 36 --exact flat twocolour \
  -- "$manifest" "$work/6bpp" || status=1
echo
echo "8-bit images at 8 bpp"
"$python" "$root/dv/tests/psnr.py" --depth 8 --min-8bit 40 --exact flat twocolour \
  -- "$manifest" "$work/8bpp" || status=1
echo
echo "10-bit images at 10 bpp"
"$python" "$root/dv/tests/psnr.py" --depth 10 --min-10bit 40 "$manifest" "$work/10bpp" || status=1
exit $status
