bind ust_jang ust_jang_checker u_jang_checker (.*);
