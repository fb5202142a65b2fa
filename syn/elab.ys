proc
flatten
check
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
check -assert
