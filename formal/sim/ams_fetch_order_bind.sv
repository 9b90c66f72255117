// Fetch order checker bind
bind ams_fetch ams_fetch_order_checker u_fetch_order_checker (.*);
