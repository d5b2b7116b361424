# Report variables that the front end tied to all-x because nothing drives them
/^  module / { module = $2 }
/^module / { module = $2 }
/^  cell \$buf / { in_buf = 1; next }
in_buf && /connect \\A [0-9]+'x+$/ { pending = 1; next }
in_buf && /connect \\Y / {
  if (pending) { print "undriven: " module " " $3; found = 1 }
  pending = 0; in_buf = 0; next
}
/^  end/ { in_buf = 0; pending = 0 }
END { if (found) exit 1 }
