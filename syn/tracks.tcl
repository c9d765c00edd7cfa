# Routing tracks at the pitches of the technology LEF
make_tracks
