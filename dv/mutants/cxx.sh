#!/usr/bin/env bash
# Mutant compiler wrapper
set -u
args=("$@" -O0)
source=""
object=""
for ((i = 0; i < ${#args[@]}; i++)); do
  case "${args[i]}" in
    -o) object=${args[i + 1]:-} ;;
    *.c | *.cpp) source=${args[i]} ;;
  esac
done

# Compile the Verilator output of the copy, links and headers as they come
if [ -z "${MUTANT_OBJECTS:-}" ] || [ -z "$object" ] || [[ "$source" != */* ]]; then
  exec g++ "${args[@]}"
fi

# Key the object on its flags and its preprocessed text, with the copy folder left out.
# A source whose text or headers differ in any way gets a key of its own.
flags=()
for ((i = 0; i < ${#args[@]}; i++)); do
  case "${args[i]}" in
    -o) i=$((i + 1)) ;;
    -MMD | -MD | -MP) ;;
    *) flags+=("${args[i]}") ;;
  esac
done
key=$({
  printf '%s\n' "${flags[@]}" | sed "s#${MUTANT_COPIES:-/nowhere}/[^/]*/#COPY/#g"
  g++ "${flags[@]}" -E -P 2>/dev/null || echo "unreadable $$ $RANDOM"
} | sha256sum | cut -c1-40)
cached="$MUTANT_OBJECTS/$key.o"

# Reuse the object, or compile and keep it
if [ -s "$cached" ]; then
  exec cp "$cached" "$object"
fi
g++ "${args[@]}" || exit
mkdir -p "$MUTANT_OBJECTS"
cp "$object" "$cached.$$" && mv "$cached.$$" "$cached"
