/Additional timing (wires|gates)/ {skip = 1; next}
/^[ \t]*specify/ {skip = 1; next}
/^[ \t]*endspecify/ {skip = 0; next}
/^[ \t]*wire delayed_/ {next}
!skip {gsub(/delayed_/, ""); print}
