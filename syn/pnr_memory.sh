#!/bin/sh
# Memory reservation of a layout run

folder=$1
name=$2
need=$3
budget=$4
owner=$5

# Refuse a run that could never start
if [ "$need" -gt "$budget" ]; then
  echo "pnr: FAIL: $name needs $need GB, more than the $budget GB of PNR_MEMORY_GB"
  exit 1
fi

mkdir -p "$folder"
exec 9> "$folder/lock"
waiting=0
while :; do
  flock 9

  # Add up the reservations whose runs are still alive
  reserved=0
  holders=
  for file in "$folder"/*.gb; do
    [ -e "$file" ] || continue
    read -r pid size < "$file"
    if kill -0 "$pid" 2> /dev/null; then
      reserved=$((reserved + size))
      holders="$holders $(basename "$file" .gb)"
    else
      rm -f "$file"
    fi
  done

  # Take the memory when it fits the budget and is free now
  available=$(awk '/^MemAvailable:/ {print int($2 / 1048576)}' /proc/meminfo)
  if [ $((reserved + need)) -le "$budget" ] && [ "$available" -ge "$need" ]; then
    echo "$owner $need" > "$folder/$name.gb"
    flock -u 9
    [ $waiting -eq 0 ] || echo "pnr: $name got its $need GB after waiting $waiting s"
    exit 0
  fi
  flock -u 9

  if [ $waiting -eq 0 ]; then
    echo "pnr: $name waits for $need GB, with $reserved GB reserved by${holders:- none} and $available GB free"
  fi
  sleep 20
  waiting=$((waiting + 20))
done
