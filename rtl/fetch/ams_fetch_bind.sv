// Fetch checker bind
bind ams_fetch ams_fetch_checker #(.FETCH_QUEUE_DEPTH(FETCH_QUEUE_DEPTH)) u_fetch_checker (.*);
